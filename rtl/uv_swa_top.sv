// Ulva-SWA Smith-Waterman search engine top level.
// The command processor takes jobs from four submission rings and runs each
// job strip by strip: the profile loader shifts the query rows into the array,
// the streamer and the boundary manager push the database through it, and the
// hit filter and result writer put the results into the job's result ring.
// The traceback engine then recomputes the selected pairs and writes their
// transcripts behind the other records.
`include "uv_assert.svh"

module uv_swa_top
  import uv_pkg::*;
#(
    parameter uv_build_e Build = BUILD_PROTEIN
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4 completer
    input  logic                apb_psel_i,
    input  logic                apb_penable_i,
    input  logic                apb_pwrite_i,
    input  logic [ApbAddrW-1:0] apb_paddr_i,
    input  logic [ApbDataW-1:0] apb_pwdata_i,
    input  logic [         3:0] apb_pstrb_i,
    input  logic [         2:0] apb_pprot_i,
    output logic [ApbDataW-1:0] apb_prdata_o,
    output logic                apb_pready_o,
    output logic                apb_pslverr_o,

    // AXI4 manager, write address
    output logic [ AxiIdW-1:0] axi_awid_o,
    output logic [  AddrW-1:0] axi_awaddr_o,
    output logic [AxiLenW-1:0] axi_awlen_o,
    output logic [        2:0] axi_awsize_o,
    output logic [        1:0] axi_awburst_o,
    output logic               axi_awlock_o,
    output logic [        3:0] axi_awcache_o,
    output logic [        2:0] axi_awprot_o,
    output logic [        3:0] axi_awqos_o,
    output logic               axi_awvalid_o,
    input  logic               axi_awready_i,

    // AXI4 manager, write data
    output logic [DataW-1:0] axi_wdata_o,
    output logic [StrbW-1:0] axi_wstrb_o,
    output logic             axi_wlast_o,
    output logic             axi_wvalid_o,
    input  logic             axi_wready_i,

    // AXI4 manager, write response
    input  logic [AxiIdW-1:0] axi_bid_i,
    input  logic [       1:0] axi_bresp_i,
    input  logic              axi_bvalid_i,
    output logic              axi_bready_o,

    // AXI4 manager, read address
    output logic [ AxiIdW-1:0] axi_arid_o,
    output logic [  AddrW-1:0] axi_araddr_o,
    output logic [AxiLenW-1:0] axi_arlen_o,
    output logic [        2:0] axi_arsize_o,
    output logic [        1:0] axi_arburst_o,
    output logic               axi_arlock_o,
    output logic [        3:0] axi_arcache_o,
    output logic [        2:0] axi_arprot_o,
    output logic [        3:0] axi_arqos_o,
    output logic               axi_arvalid_o,
    input  logic               axi_arready_i,

    // AXI4 manager, read data
    input  logic [AxiIdW-1:0] axi_rid_i,
    input  logic [ DataW-1:0] axi_rdata_i,
    input  logic [       1:0] axi_rresp_i,
    input  logic              axi_rlast_i,
    input  logic              axi_rvalid_i,
    output logic              axi_rready_o,

    output logic irq_o
);

  localparam int unsigned RowBits = row_bits(Build);
  localparam int unsigned ArrayGroups = array_groups(build_pes(Build));

  logic                                                rst_n;

  // Registers to command processor
  uv_queue_cfg_t   [          NumQueues-1:0]           queue_cfg;
  uv_queue_state_t [          NumQueues-1:0]           queue_state;
  logic            [          NumQueues-1:0]           queue_busy;
  logic            [          NumQueues-1:0]           queue_abort;
  logic            [          NumQueues-1:0]           queue_resume;
  logic            [          NumQueues-1:0]           queue_ring_reset;
  logic                                                enable;
  logic            [              AddrW-1:0]           spill_base;
  logic            [              AddrW-1:0]           spill_size;
  logic            [              AddrW-1:0]           scratch_base;
  logic            [              AddrW-1:0]           scratch_size;
  logic                                                job_end_valid;
  uv_job_end_t                                         job_end;
  logic                                                busy;
  logic            [             QueueW-1:0]           active_queue;
  uv_perf_t                                            perf;

  // Job control
  uv_job_cfg_t                                         job_cfg;
  logic                                                job_start;
  logic                                                job_stop;
  logic                                                prof_start;
  logic            [             StripW-1:0]           prof_strip;
  logic                                                prof_done;
  logic                                                pass_start;
  logic            [             StripW-1:0]           pass_strip;
  logic                                                pass_done;
  logic                                                list_start;
  logic                                                list_done;
  logic                                                tb_start;
  logic                                                tb_done;
  logic                                                cmpl_valid;
  logic                                                cmpl_ready;
  uv_cmpl_req_t                                        cmpl;
  logic                                                cmpl_done;
  logic                                                cmpl_err;
  uv_unit_err_t    [           NumUnits-1:0]           unit_err;
  logic            [           NumUnits-1:0]           unit_idle;

  // DMA read clients
  logic            [       NumRdClients-1:0]           rd_req_valid;
  logic            [       NumRdClients-1:0]           rd_req_ready;
  uv_dma_req_t     [       NumRdClients-1:0]           rd_req;
  logic            [       NumRdClients-1:0]           rd_req_down;
  logic            [       NumRdClients-1:0]           rd_data_valid;
  logic            [       NumRdClients-1:0]           rd_data_ready;
  uv_dma_rdata_t   [       NumRdClients-1:0]           rd_data;

  // DMA write clients
  logic            [       NumWrClients-1:0]           wr_req_valid;
  logic            [       NumWrClients-1:0]           wr_req_ready;
  uv_dma_req_t     [       NumWrClients-1:0]           wr_req;
  logic            [       NumWrClients-1:0]           wr_data_valid;
  logic            [       NumWrClients-1:0]           wr_data_ready;
  uv_dma_wdata_t   [       NumWrClients-1:0]           wr_data;
  logic            [       NumWrClients-1:0]           wr_resp_valid;
  logic            [       NumWrClients-1:0]           wr_resp_ready;
  uv_dma_wresp_t   [       NumWrClients-1:0]           wr_resp;

  // Streamer to boundary, index 0 is stream A
  logic            [                    1:0]           seq_valid;
  logic            [                    1:0]           seq_ready;
  uv_seq_info_t    [                    1:0]           seq;
  logic            [                    1:0]           res_valid;
  logic            [                    1:0]           res_ready;
  uv_res_t         [                    1:0]           res;
  logic            [                    1:0]           stream_end;

  // Array edge
  logic            [        ArrayGroups-1:0]           advance;
  uv_slot_in_t                                         slot_in;
  uv_slot_out_t                                        slot_out;
  logic                                                row_shift;
  logic            [            RowBits-1:0]           row;

  // Packed passes: group bits, exit taps and per-query thresholds
  uv_group_cfg_t   [        QueryGroups-1:0]           group_cfg;
  logic            [$clog2(PesNucleotide):0]           packed_rows;
  logic                                                tap_on;
  logic                                                tap_stream;
  logic            [        QueryGroups-1:0]           tap_valid;
  logic            [        QueryGroups-1:0]           tap_ready;
  uv_tap_result_t  [        QueryGroups-1:0]           tap;
  logic                                                tap_room;
  logic                                                threshold_valid;
  uv_query_idx_t                                       threshold_query;
  logic            [             ScoreW-1:0]           threshold_value;

  // Boundary to hit filter to result writer
  logic                                                result_valid;
  logic                                                result_ready;
  uv_result_t                                          result;
  logic                                                rec_valid;
  logic                                                rec_ready;
  uv_rec_t                                             rec;

  // Traceback engine
  logic                                                tb_rec_valid;
  logic                                                tb_rec_ready;
  logic                                                tb_rec_reserve;
  logic                                                tb_rec_fill;
  uv_rec_t                                             tb_rec;
  logic            [          RingSizeW-1:0]           rec_count;
  logic                                                rec_idle;
  logic                                                tb_row_valid;
  logic            [               ResW-1:0]           tb_row_code;
  logic                                                tb_row_active;
  logic                                                tb_row_ready;
  logic                                                tb_row_shifted;
  logic                                                tb_sel;
  logic            [              TbPes-1:0][ResW-1:0] tb_sel_code;
  logic            [              TbPes-1:0][SubW-1:0] tb_sub;

  uv_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  uv_regs #(
      .Build(Build)
  ) u_regs (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .psel_i            (apb_psel_i),
      .penable_i         (apb_penable_i),
      .pwrite_i          (apb_pwrite_i),
      .paddr_i           (apb_paddr_i),
      .pwdata_i          (apb_pwdata_i),
      .pstrb_i           (apb_pstrb_i),
      .pprot_i           (apb_pprot_i),
      .prdata_o          (apb_prdata_o),
      .pready_o          (apb_pready_o),
      .pslverr_o         (apb_pslverr_o),
      .queue_cfg_o       (queue_cfg),
      .queue_abort_o     (queue_abort),
      .queue_resume_o    (queue_resume),
      .queue_ring_reset_o(queue_ring_reset),
      .enable_o          (enable),
      .spill_base_o      (spill_base),
      .spill_size_o      (spill_size),
      .scratch_base_o    (scratch_base),
      .scratch_size_o    (scratch_size),
      .queue_state_i     (queue_state),
      .queue_busy_i      (queue_busy),
      .job_end_valid_i   (job_end_valid),
      .job_end_i         (job_end),
      .busy_i            (busy),
      .active_queue_i    (active_queue),
      .perf_i            (perf),
      .irq_o             (irq_o)
  );

  uv_cmd #(
      .Build(Build)
  ) u_cmd (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .queue_cfg_i       (queue_cfg),
      .queue_abort_i     (queue_abort),
      .queue_resume_i    (queue_resume),
      .queue_ring_reset_i(queue_ring_reset),
      .enable_i          (enable),
      .spill_base_i      (spill_base),
      .spill_size_i      (spill_size),
      .scratch_base_i    (scratch_base),
      .scratch_size_i    (scratch_size),
      .queue_state_o     (queue_state),
      .queue_busy_o      (queue_busy),
      .job_end_valid_o   (job_end_valid),
      .job_end_o         (job_end),
      .busy_o            (busy),
      .active_queue_o    (active_queue),
      .rd_req_valid_o    (rd_req_valid[RdCmd]),
      .rd_req_ready_i    (rd_req_ready[RdCmd]),
      .rd_req_o          (rd_req[RdCmd]),
      .rd_data_valid_i   (rd_data_valid[RdCmd]),
      .rd_data_ready_o   (rd_data_ready[RdCmd]),
      .rd_data_i         (rd_data[RdCmd]),
      .job_cfg_o         (job_cfg),
      .job_start_o       (job_start),
      .job_stop_o        (job_stop),
      .prof_start_o      (prof_start),
      .prof_strip_o      (prof_strip),
      .prof_done_i       (prof_done),
      .pass_start_o      (pass_start),
      .pass_strip_o      (pass_strip),
      .pass_done_i       (pass_done),
      .list_start_o      (list_start),
      .list_done_i       (list_done),
      .tb_start_o        (tb_start),
      .tb_done_i         (tb_done),
      .cmpl_valid_o      (cmpl_valid),
      .cmpl_ready_i      (cmpl_ready),
      .cmpl_o            (cmpl),
      .cmpl_done_i       (cmpl_done),
      .cmpl_err_i        (cmpl_err),
      .unit_err_i        (unit_err),
      .unit_idle_i       (unit_idle)
  );

  // Only the stream readers ask for descending bursts
  assign rd_req_down[RdCmd]       = 1'b0;
  assign rd_req_down[RdProfile]   = 1'b0;
  assign rd_req_down[RdStreamHd]  = 1'b0;
  assign rd_req_down[RdRefill]    = 1'b0;
  assign rd_req_down[RdTraceback] = 1'b0;

  uv_dma u_dma (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .rd_req_valid_i (rd_req_valid),
      .rd_req_ready_o (rd_req_ready),
      .rd_req_i       (rd_req),
      .rd_req_down_i  (rd_req_down),
      .rd_data_valid_o(rd_data_valid),
      .rd_data_ready_i(rd_data_ready),
      .rd_data_o      (rd_data),
      .wr_req_valid_i (wr_req_valid),
      .wr_req_ready_o (wr_req_ready),
      .wr_req_i       (wr_req),
      .wr_data_valid_i(wr_data_valid),
      .wr_data_ready_o(wr_data_ready),
      .wr_data_i      (wr_data),
      .wr_resp_valid_o(wr_resp_valid),
      .wr_resp_ready_i(wr_resp_ready),
      .wr_resp_o      (wr_resp),
      .idle_o         (unit_idle[UnitDma]),
      .axi_awid_o     (axi_awid_o),
      .axi_awaddr_o   (axi_awaddr_o),
      .axi_awlen_o    (axi_awlen_o),
      .axi_awsize_o   (axi_awsize_o),
      .axi_awburst_o  (axi_awburst_o),
      .axi_awlock_o   (axi_awlock_o),
      .axi_awcache_o  (axi_awcache_o),
      .axi_awprot_o   (axi_awprot_o),
      .axi_awqos_o    (axi_awqos_o),
      .axi_awvalid_o  (axi_awvalid_o),
      .axi_awready_i  (axi_awready_i),
      .axi_wdata_o    (axi_wdata_o),
      .axi_wstrb_o    (axi_wstrb_o),
      .axi_wlast_o    (axi_wlast_o),
      .axi_wvalid_o   (axi_wvalid_o),
      .axi_wready_i   (axi_wready_i),
      .axi_bid_i      (axi_bid_i),
      .axi_bresp_i    (axi_bresp_i),
      .axi_bvalid_i   (axi_bvalid_i),
      .axi_bready_o   (axi_bready_o),
      .axi_arid_o     (axi_arid_o),
      .axi_araddr_o   (axi_araddr_o),
      .axi_arlen_o    (axi_arlen_o),
      .axi_arsize_o   (axi_arsize_o),
      .axi_arburst_o  (axi_arburst_o),
      .axi_arlock_o   (axi_arlock_o),
      .axi_arcache_o  (axi_arcache_o),
      .axi_arprot_o   (axi_arprot_o),
      .axi_arqos_o    (axi_arqos_o),
      .axi_arvalid_o  (axi_arvalid_o),
      .axi_arready_i  (axi_arready_i),
      .axi_rid_i      (axi_rid_i),
      .axi_rdata_i    (axi_rdata_i),
      .axi_rresp_i    (axi_rresp_i),
      .axi_rlast_i    (axi_rlast_i),
      .axi_rvalid_i   (axi_rvalid_i),
      .axi_rready_o   (axi_rready_o)
  );

  uv_profile #(
      .Build(Build)
  ) u_profile (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .job_cfg_i        (job_cfg),
      .job_stop_i       (job_stop),
      .start_i          (prof_start),
      .strip_i          (prof_strip),
      .done_o           (prof_done),
      .rd_req_valid_o   (rd_req_valid[RdProfile]),
      .rd_req_ready_i   (rd_req_ready[RdProfile]),
      .rd_req_o         (rd_req[RdProfile]),
      .rd_data_valid_i  (rd_data_valid[RdProfile]),
      .rd_data_ready_o  (rd_data_ready[RdProfile]),
      .rd_data_i        (rd_data[RdProfile]),
      .row_shift_o      (row_shift),
      .row_o            (row),
      .tb_row_valid_i   (tb_row_valid),
      .tb_row_code_i    (tb_row_code),
      .tb_row_active_i  (tb_row_active),
      .tb_row_ready_o   (tb_row_ready),
      .tb_row_shifted_o (tb_row_shifted),
      .group_cfg_o      (group_cfg),
      .packed_rows_o    (packed_rows),
      .threshold_valid_o(threshold_valid),
      .threshold_query_o(threshold_query),
      .threshold_value_o(threshold_value),
      .err_o            (unit_err[UnitProfile]),
      .idle_o           (unit_idle[UnitProfile])
  );

  uv_db_stream #(
      .Build(Build)
  ) u_db_stream (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .job_cfg_i       (job_cfg),
      .job_stop_i      (job_stop),
      .pass_start_i    (pass_start),
      .hd_req_valid_o  (rd_req_valid[RdStreamHd]),
      .hd_req_ready_i  (rd_req_ready[RdStreamHd]),
      .hd_req_o        (rd_req[RdStreamHd]),
      .hd_data_valid_i (rd_data_valid[RdStreamHd]),
      .hd_data_ready_o (rd_data_ready[RdStreamHd]),
      .hd_data_i       (rd_data[RdStreamHd]),
      .res_req_valid_o (rd_req_valid[RdStreamB:RdStreamA]),
      .res_req_ready_i (rd_req_ready[RdStreamB:RdStreamA]),
      .res_req_o       (rd_req[RdStreamB:RdStreamA]),
      .res_req_down_o  (rd_req_down[RdStreamB:RdStreamA]),
      .res_data_valid_i(rd_data_valid[RdStreamB:RdStreamA]),
      .res_data_ready_o(rd_data_ready[RdStreamB:RdStreamA]),
      .res_data_i      (rd_data[RdStreamB:RdStreamA]),
      .seq_valid_o     (seq_valid),
      .seq_ready_i     (seq_ready),
      .seq_o           (seq),
      .res_valid_o     (res_valid),
      .res_ready_i     (res_ready),
      .res_o           (res),
      .stream_end_o    (stream_end),
      .err_o           (unit_err[UnitStream]),
      .idle_o          (unit_idle[UnitStream])
  );

  uv_array #(
      .Build        (Build),
      .AdvanceCopies(ArrayGroups)
  ) u_array (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .advance_i    (advance),
      .slot_i       (slot_in),
      .slot_o       (slot_out),
      .row_shift_i  (row_shift),
      .row_i        (row),
      .gap_open_i   (job_cfg.gap_open),
      .gap_ext_i    (job_cfg.gap_ext),
      .match_i      (job_cfg.match),
      .mismatch_i   (job_cfg.mismatch),
      .n_score_i    (job_cfg.n_score),
      .tb_sel_i     (tb_sel),
      .tb_sel_code_i(tb_sel_code),
      .tb_sub_o     (tb_sub),
      .group_cfg_i  (group_cfg),
      .tap_on_i     (tap_on),
      .tap_stream_i (tap_stream),
      .tap_valid_o  (tap_valid),
      .tap_ready_i  (tap_ready),
      .tap_o        (tap),
      .tap_room_o   (tap_room)
  );

  uv_boundary #(
      .Build(Build)
  ) u_boundary (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .job_cfg_i          (job_cfg),
      .job_stop_i         (job_stop),
      .pass_start_i       (pass_start),
      .pass_strip_i       (pass_strip),
      .pass_done_o        (pass_done),
      .seq_valid_i        (seq_valid),
      .seq_ready_o        (seq_ready),
      .seq_i              (seq),
      .res_valid_i        (res_valid),
      .res_ready_o        (res_ready),
      .res_i              (res),
      .stream_end_i       (stream_end),
      .advance_o          (advance),
      .slot_o             (slot_in),
      .slot_i             (slot_out),
      .refill_req_valid_o (rd_req_valid[RdRefill]),
      .refill_req_ready_i (rd_req_ready[RdRefill]),
      .refill_req_o       (rd_req[RdRefill]),
      .refill_data_valid_i(rd_data_valid[RdRefill]),
      .refill_data_ready_o(rd_data_ready[RdRefill]),
      .refill_data_i      (rd_data[RdRefill]),
      .spill_req_valid_o  (wr_req_valid[WrSpill]),
      .spill_req_ready_i  (wr_req_ready[WrSpill]),
      .spill_req_o        (wr_req[WrSpill]),
      .spill_data_valid_o (wr_data_valid[WrSpill]),
      .spill_data_ready_i (wr_data_ready[WrSpill]),
      .spill_data_o       (wr_data[WrSpill]),
      .spill_resp_valid_i (wr_resp_valid[WrSpill]),
      .spill_resp_ready_o (wr_resp_ready[WrSpill]),
      .spill_resp_i       (wr_resp[WrSpill]),
      .result_valid_o     (result_valid),
      .result_ready_i     (result_ready),
      .result_o           (result),
      .packed_rows_i      (packed_rows),
      .tap_on_o           (tap_on),
      .tap_stream_o       (tap_stream),
      .tap_valid_i        (tap_valid),
      .tap_ready_o        (tap_ready),
      .tap_i              (tap),
      .tap_room_i         (tap_room),
      .perf_advance_o     (perf.advance),
      .perf_stall_in_o    (perf.stall_in),
      .perf_stall_out_o   (perf.stall_out),
      .perf_cells_o       (perf.cells),
      .perf_seq_done_o    (perf.seq_done),
      .perf_in_pass_o     (perf.in_pass),
      .err_o              (unit_err[UnitBoundary]),
      .idle_o             (unit_idle[UnitBoundary])
  );

  uv_hit_filter u_hit_filter (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .job_cfg_i        (job_cfg),
      .job_start_i      (job_start),
      .job_stop_i       (job_stop),
      .result_valid_i   (result_valid),
      .result_ready_o   (result_ready),
      .result_i         (result),
      .threshold_valid_i(threshold_valid),
      .threshold_query_i(threshold_query),
      .threshold_value_i(threshold_value),
      .list_start_i     (list_start),
      .list_done_o      (list_done),
      .rec_valid_o      (rec_valid),
      .rec_ready_i      (rec_ready),
      .rec_o            (rec),
      .perf_hit_o       (perf.hit),
      .idle_o           (unit_idle[UnitHitFilter])
  );

  // The hit filter and the DMA never stop a job themselves
  assign unit_err[UnitHitFilter] = '0;
  assign unit_err[UnitDma] = '0;

  uv_result_writer u_result_writer (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .job_cfg_i      (job_cfg),
      .job_start_i    (job_start),
      .job_stop_i     (job_stop),
      .flush_i        (list_done),
      .rec_valid_i    (rec_valid),
      .rec_ready_o    (rec_ready),
      .rec_i          (rec),
      .tb_rec_valid_i (tb_rec_valid),
      .tb_rec_ready_o (tb_rec_ready),
      .tb_reserve_i   (tb_rec_reserve),
      .tb_fill_i      (tb_rec_fill),
      .tb_rec_i       (tb_rec),
      .rec_count_o    (rec_count),
      .rec_idle_o     (rec_idle),
      .cmpl_valid_i   (cmpl_valid),
      .cmpl_ready_o   (cmpl_ready),
      .cmpl_i         (cmpl),
      .cmpl_done_o    (cmpl_done),
      .cmpl_err_o     (cmpl_err),
      .wr_req_valid_o (wr_req_valid[WrResult]),
      .wr_req_ready_i (wr_req_ready[WrResult]),
      .wr_req_o       (wr_req[WrResult]),
      .wr_data_valid_o(wr_data_valid[WrResult]),
      .wr_data_ready_i(wr_data_ready[WrResult]),
      .wr_data_o      (wr_data[WrResult]),
      .wr_resp_valid_i(wr_resp_valid[WrResult]),
      .wr_resp_ready_o(wr_resp_ready[WrResult]),
      .wr_resp_i      (wr_resp[WrResult]),
      .err_o          (unit_err[UnitResult]),
      .idle_o         (unit_idle[UnitResult])
  );

  uv_traceback #(
      .Build(Build)
  ) u_traceback (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .job_cfg_i       (job_cfg),
      .job_stop_i      (job_stop),
      .start_i         (tb_start),
      .done_o          (tb_done),
      .rec_count_i     (rec_count),
      .rec_idle_i      (rec_idle),
      .rd_req_valid_o  (rd_req_valid[RdTraceback]),
      .rd_req_ready_i  (rd_req_ready[RdTraceback]),
      .rd_req_o        (rd_req[RdTraceback]),
      .rd_data_valid_i (rd_data_valid[RdTraceback]),
      .rd_data_ready_o (rd_data_ready[RdTraceback]),
      .rd_data_i       (rd_data[RdTraceback]),
      .wr_req_valid_o  (wr_req_valid[WrScratch]),
      .wr_req_ready_i  (wr_req_ready[WrScratch]),
      .wr_req_o        (wr_req[WrScratch]),
      .wr_data_valid_o (wr_data_valid[WrScratch]),
      .wr_data_ready_i (wr_data_ready[WrScratch]),
      .wr_data_o       (wr_data[WrScratch]),
      .wr_resp_valid_i (wr_resp_valid[WrScratch]),
      .wr_resp_ready_o (wr_resp_ready[WrScratch]),
      .wr_resp_i       (wr_resp[WrScratch]),
      .rec_valid_o     (tb_rec_valid),
      .rec_ready_i     (tb_rec_ready),
      .rec_reserve_o   (tb_rec_reserve),
      .rec_fill_o      (tb_rec_fill),
      .rec_o           (tb_rec),
      .tb_row_valid_o  (tb_row_valid),
      .tb_row_ready_i  (tb_row_ready),
      .tb_row_code_o   (tb_row_code),
      .tb_row_active_o (tb_row_active),
      .tb_row_shifted_i(tb_row_shifted),
      .tb_sel_o        (tb_sel),
      .tb_sel_code_o   (tb_sel_code),
      .tb_sub_i        (tb_sub),
      .err_o           (unit_err[UnitTraceback]),
      .idle_o          (unit_idle[UnitTraceback]),
      .busy_o          (perf.tb_busy)
  );

  assign perf.busy = busy;


  // AXI manager handshakes at the ports
  `UV_ASSERT_KNOWN(AxiValidKnown, {axi_arvalid_o, axi_awvalid_o, axi_wvalid_o, axi_rready_o,
                                   axi_bready_o}, clk_i, rst_n)
  `UV_ASSERT_HANDSHAKE(AxiArHandshake, axi_arvalid_o, axi_arready_i, {
                       axi_arid_o, axi_araddr_o, axi_arlen_o, axi_arsize_o, axi_arburst_o,
                       axi_arlock_o, axi_arcache_o, axi_arprot_o, axi_arqos_o}, clk_i, rst_n)
  `UV_ASSERT_HANDSHAKE(AxiAwHandshake, axi_awvalid_o, axi_awready_i, {
                       axi_awid_o, axi_awaddr_o, axi_awlen_o, axi_awsize_o, axi_awburst_o,
                       axi_awlock_o, axi_awcache_o, axi_awprot_o, axi_awqos_o}, clk_i, rst_n)
  `UV_ASSERT_HANDSHAKE(AxiWHandshake, axi_wvalid_o, axi_wready_i, {axi_wdata_o, axi_wstrb_o,
                                                                   axi_wlast_o}, clk_i, rst_n)

  // APB completer response
  `UV_ASSERT_KNOWN(ApbReadyKnown, apb_pready_o, clk_i, rst_n)
  `UV_ASSERT(ApbErrorKnown, apb_psel_i && apb_penable_i && apb_pready_o |-> !$isunknown
                            (apb_pslverr_o), clk_i, rst_n)

endmodule
