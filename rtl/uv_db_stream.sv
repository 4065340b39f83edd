// Database streamer. On every pass start it walks the segment list, parses the
// sequence headers, pairs the sequences into streams A and B with their spill
// regions, and reads and unpacks each stream's residues for the boundary manager.
// The first error of a job is reported once, and new reads stop until the job
// stop has drained every burst already issued.
`include "uv_assert.svh"

module uv_db_stream
  import uv_pkg::*;
#(
    parameter uv_build_e Build = BUILD_PROTEIN
) (
    input logic        clk_i,
    input logic        rst_ni,
    input uv_job_cfg_t job_cfg_i,
    input logic        job_stop_i,
    input logic        pass_start_i,

    // Header read client
    output logic          hd_req_valid_o,
    input  logic          hd_req_ready_i,
    output uv_dma_req_t   hd_req_o,
    input  logic          hd_data_valid_i,
    output logic          hd_data_ready_o,
    input  uv_dma_rdata_t hd_data_i,

    // Residue read clients, index 0 is stream A
    output logic          [1:0] res_req_valid_o,
    input  logic          [1:0] res_req_ready_i,
    output uv_dma_req_t   [1:0] res_req_o,
    output logic          [1:0] res_req_down_o,
    input  logic          [1:0] res_data_valid_i,
    output logic          [1:0] res_data_ready_o,
    input  uv_dma_rdata_t [1:0] res_data_i,

    // Boundary manager
    output logic         [1:0] seq_valid_o,
    input  logic         [1:0] seq_ready_i,
    output uv_seq_info_t [1:0] seq_o,
    output logic         [1:0] res_valid_o,
    input  logic         [1:0] res_ready_i,
    output uv_res_t      [1:0] res_o,
    output logic         [1:0] stream_end_o,

    output uv_unit_err_t err_o,
    output logic         idle_o
);

  localparam bit Nucleotide = (Build == BUILD_NUCLEOTIDE);
  localparam int unsigned BeatAddrW = AddrW - BeatOffW;

  logic                         start;
  logic                         halt;
  logic         [          1:0] reverse;

  // Walker to pairing
  logic                         rec_valid;
  logic                         rec_ready;
  logic         [  SeqLenW-1:0] rec_len;
  logic         [BeatAddrW-1:0] rec_beat;
  logic                         walk_done;
  logic                         walk_err;
  uv_err_e                      walk_code;
  logic                         walk_idle;

  // Pairing to readers
  logic         [          1:0] info_valid;
  logic         [          1:0] info_ready;
  uv_seq_info_t [          1:0] info;
  logic                         list_done;
  logic                         spill_err;

  logic         [          1:0] bus_err;
  logic         [          1:0] res_err;
  logic         [          1:0] reader_idle;

  // First error of the job
  logic                         reported_q;
  uv_unit_err_t                 err_q;
  uv_unit_err_t                 err_next;

  // Fields of the job used elsewhere, sub-beat address bits, and spill size
  // bits above the 4 GB that the register holds
  logic                         unused_cfg;
  assign unused_cfg = ^{job_cfg_i.queue, job_cfg_i.desc_index, job_cfg_i.tag, job_cfg_i.tb_sel,
                        job_cfg_i.query_packed, job_cfg_i.query_count,
                        job_cfg_i.query_len, job_cfg_i.gap_open, job_cfg_i.gap_ext,
                        job_cfg_i.threshold, job_cfg_i.match, job_cfg_i.mismatch,
                        job_cfg_i.n_score, job_cfg_i.query_addr, job_cfg_i.matrix_addr,
                        job_cfg_i.ring_base, job_cfg_i.ring_size, job_cfg_i.scratch_base,
                        job_cfg_i.scratch_size, job_cfg_i.seg_addr[BeatOffW-1:0],
                        job_cfg_i.spill_base[BeatOffW-1:0], job_cfg_i.spill_size[BeatOffW-1:0],
                        job_cfg_i.spill_size[AddrW-1:32]};

  // A stop wins over a start in the same cycle
  assign start = pass_start_i && !job_stop_i;
  assign halt = reported_q;

  // Stream A reads backward only for a reverse-only job, stream B with any reverse strand
  assign reverse[0] = Nucleotide && job_cfg_i.strand_rev && !job_cfg_i.strand_fwd;
  assign reverse[1] = Nucleotide && job_cfg_i.strand_rev;

  uv_db_stream_walk #(
      .Build(Build)
  ) u_walk (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .seg_beat_i     (job_cfg_i.seg_addr[AddrW-1:BeatOffW]),
      .seg_count_i    (job_cfg_i.seg_count),
      .start_i        (start),
      .stop_i         (job_stop_i),
      .halt_i         (halt),
      .hd_req_valid_o (hd_req_valid_o),
      .hd_req_ready_i (hd_req_ready_i),
      .hd_req_o       (hd_req_o),
      .hd_data_valid_i(hd_data_valid_i),
      .hd_data_ready_o(hd_data_ready_o),
      .hd_data_i      (hd_data_i),
      .rec_valid_o    (rec_valid),
      .rec_ready_i    (rec_ready),
      .rec_len_o      (rec_len),
      .rec_beat_o     (rec_beat),
      .done_o         (walk_done),
      .err_valid_o    (walk_err),
      .err_code_o     (walk_code),
      .idle_o         (walk_idle)
  );

  uv_db_stream_pair #(
      .Build(Build)
  ) u_pair (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .strand_fwd_i (job_cfg_i.strand_fwd),
      .strand_rev_i (job_cfg_i.strand_rev),
      .num_strips_i (job_cfg_i.num_strips),
      .spill_base_i (job_cfg_i.spill_base[AddrW-1:BeatOffW]),
      .spill_beats_i(job_cfg_i.spill_size[31:BeatOffW]),
      .start_i      (start),
      .stop_i       (job_stop_i),
      .rec_valid_i  (rec_valid),
      .rec_ready_o  (rec_ready),
      .rec_len_i    (rec_len),
      .rec_beat_i   (rec_beat),
      .walk_done_i  (walk_done),
      .info_valid_o (info_valid),
      .info_ready_i (info_ready),
      .info_o       (info),
      .list_done_o  (list_done),
      .err_valid_o  (spill_err)
  );

  for (genvar s = 0; s < 2; s++) begin : gen_reader
    uv_db_stream_reader #(
        .Build(Build)
    ) u_reader (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .start_i     (start),
        .stop_i      (job_stop_i),
        .halt_i      (halt),
        .reverse_i   (reverse[s]),
        .alpha_size_i(job_cfg_i.alpha_size),
        .info_valid_i(info_valid[s]),
        .info_ready_o(info_ready[s]),
        .info_i      (info[s]),
        .list_done_i (list_done),
        .req_valid_o (res_req_valid_o[s]),
        .req_ready_i (res_req_ready_i[s]),
        .req_o       (res_req_o[s]),
        .req_down_o  (res_req_down_o[s]),
        .data_valid_i(res_data_valid_i[s]),
        .data_ready_o(res_data_ready_o[s]),
        .data_i      (res_data_i[s]),
        .seq_valid_o (seq_valid_o[s]),
        .seq_ready_i (seq_ready_i[s]),
        .seq_o       (seq_o[s]),
        .res_valid_o (res_valid_o[s]),
        .res_ready_i (res_ready_i[s]),
        .res_o       (res_o[s]),
        .stream_end_o(stream_end_o[s]),
        .bus_err_o   (bus_err[s]),
        .res_err_o   (res_err[s]),
        .idle_o      (reader_idle[s])
    );
  end

  // Error selection, fixed order among errors of the same cycle
  always_comb begin
    err_next = '{valid: 1'b0, code: ERR_NONE, client: CLIENT_STREAM_HD};
    if (walk_err) begin
      err_next = '{valid: 1'b1, code: walk_code, client: CLIENT_STREAM_HD};
    end else if (spill_err) begin
      err_next = '{valid: 1'b1, code: ERR_SPILL_OVERFLOW, client: CLIENT_STREAM_HD};
    end else if (bus_err[0]) begin
      err_next = '{valid: 1'b1, code: ERR_BUS, client: CLIENT_STREAM_A};
    end else if (bus_err[1]) begin
      err_next = '{valid: 1'b1, code: ERR_BUS, client: CLIENT_STREAM_B};
    end else if (res_err[0]) begin
      err_next = '{valid: 1'b1, code: ERR_INVALID_RESIDUE, client: CLIENT_STREAM_A};
    end else if (res_err[1]) begin
      err_next = '{valid: 1'b1, code: ERR_INVALID_RESIDUE, client: CLIENT_STREAM_B};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reported_q <= 1'b0;
      err_q <= '{valid: 1'b0, code: ERR_NONE, client: CLIENT_STREAM_HD};
    end else begin
      err_q.valid <= 1'b0;
      if (start) begin
        reported_q <= 1'b0;
      end else if (err_next.valid && !reported_q && !job_stop_i) begin
        reported_q <= 1'b1;
        err_q <= err_next;
      end
    end
  end

  assign err_o  = err_q;
  assign idle_o = walk_idle && (&reader_idle);

  `UV_ASSERT(ErrOnce, err_o.valid |=> !err_o.valid)
  `UV_ASSERT(ErrFirstOnly, err_o.valid |-> reported_q && !$past(reported_q))
  `UV_ASSERT(IdleWhenStopped, job_stop_i && idle_o |-> !hd_req_valid_o && !(|res_req_valid_o))
  `UV_ASSERT(NoOutputAfterStop,
             job_stop_i |=> !(|res_valid_o) && !(|seq_valid_o) && !(|stream_end_o))
  `UV_ASSERT_KNOWN(ErrValidKnown, err_o.valid)
  `UV_ASSERT_KNOWN(IdleKnown, idle_o)
  `UV_ASSERT_KNOWN(EndKnown, stream_end_o)
  `UV_ASSERT_KNOWN(ResValidKnown, res_valid_o)
  `UV_ASSERT_KNOWN(SeqValidKnown, seq_valid_o)

endmodule
