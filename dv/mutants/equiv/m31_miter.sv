// Miter of the segment walker and its mutant m31
module m31_miter
  import uv_pkg::*;
#(
    parameter  uv_build_e   Build     = BUILD_PROTEIN,
    localparam int unsigned BeatAddrW = AddrW - BeatOffW
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [BeatAddrW-1:0] seg_beat_i,
    input logic [SegCountW-1:0] seg_count_i,
    input logic                 start_i,
    input logic                 stop_i,
    input logic                 halt_i,

    input logic          hd_req_ready_i,
    input logic          hd_data_valid_i,
    input uv_dma_rdata_t hd_data_i,
    input logic          rec_ready_i
);

  typedef struct packed {
    logic                 hd_req_valid;
    uv_dma_req_t          hd_req;
    logic                 hd_data_ready;
    logic                 rec_valid;
    logic [SeqLenW-1:0]   rec_len;
    logic [BeatAddrW-1:0] rec_beat;
    logic                 done;
    logic                 err_valid;
    uv_err_e              err_code;
    logic                 idle;
  } ports_t;

  ports_t original;
  ports_t mutant;

  uv_db_stream_walk #(
      .Build(Build)
  ) u_original (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .seg_beat_i     (seg_beat_i),
      .seg_count_i    (seg_count_i),
      .start_i        (start_i),
      .stop_i         (stop_i),
      .halt_i         (halt_i),
      .hd_req_valid_o (original.hd_req_valid),
      .hd_req_ready_i (hd_req_ready_i),
      .hd_req_o       (original.hd_req),
      .hd_data_valid_i(hd_data_valid_i),
      .hd_data_ready_o(original.hd_data_ready),
      .hd_data_i      (hd_data_i),
      .rec_valid_o    (original.rec_valid),
      .rec_ready_i    (rec_ready_i),
      .rec_len_o      (original.rec_len),
      .rec_beat_o     (original.rec_beat),
      .done_o         (original.done),
      .err_valid_o    (original.err_valid),
      .err_code_o     (original.err_code),
      .idle_o         (original.idle)
  );

  uv_db_stream_walk_m31 #(
      .Build(Build)
  ) u_mutant (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .seg_beat_i     (seg_beat_i),
      .seg_count_i    (seg_count_i),
      .start_i        (start_i),
      .stop_i         (stop_i),
      .halt_i         (halt_i),
      .hd_req_valid_o (mutant.hd_req_valid),
      .hd_req_ready_i (hd_req_ready_i),
      .hd_req_o       (mutant.hd_req),
      .hd_data_valid_i(hd_data_valid_i),
      .hd_data_ready_o(mutant.hd_data_ready),
      .hd_data_i      (hd_data_i),
      .rec_valid_o    (mutant.rec_valid),
      .rec_ready_i    (rec_ready_i),
      .rec_len_o      (mutant.rec_len),
      .rec_beat_o     (mutant.rec_beat),
      .done_o         (mutant.done),
      .err_valid_o    (mutant.err_valid),
      .err_code_o     (mutant.err_code),
      .idle_o         (mutant.idle)
  );

  // Two solver steps per clock cycle, so that the gated clocks are modelled
  uv_formal_clock u_clock (.clk_i(clk_i));

  `include "equiv_miter.svh"

  // Walk registers with reset
  `SAME(live, live_q)
  `SAME(done, done_q)
  `SAME(list_left, list_left_q)
  `SAME(list_addr, list_addr_q)
  `SAME(list_pending, list_pending_q)
  `SAME(seg_active, seg_active_q)
  `SAME(req_serial, req_serial_q)
  `SAME(jumped, jumped_q)
  `SAME(hd_req_valid, hd_req_valid_q)
  `SAME(parse_serial, parse_serial_q)
  `SAME(beat_first, beat_first_q)
  `SAME(hdr_busy, hdr_busy_q)
  `SAME(rec_valid, rec_valid_q)

  // Walk registers without reset
  `START(hd_req, hd_req_q)
  `START(req_addr, req_addr_q)
  `START(req_left, req_left_q)
  `START(parse_next, parse_next_q)
  `START(gap, gap_q)
  `START(hdr_len, hdr_len_q)
  `START(hdr_beats, hdr_beats_q)
  `START(rec_beat, rec_beat_q)

  // Clock gate latches
  `START(req_gate, u_req_gate.en_latched)
  `START(position_gate, u_position_gate.en_latched)
  `START(gap_gate, u_gap_gate.en_latched)
  `START(header_gate, u_header_gate.en_latched)
  `START(next_gate, u_next_gate.en_latched)
  `START(record_gate, u_record_gate.en_latched)

  // Tag FIFO
  `SAME(tag_fifo_rd_ptr, u_tag_fifo.rd_ptr_q)
  `SAME(tag_fifo_wr_ptr, u_tag_fifo.wr_ptr_q)
  `SAME(tag_fifo_count, u_tag_fifo.count_q)
  `START(tag_fifo_mem0, u_tag_fifo.mem_q[0])
  `START(tag_fifo_mem1, u_tag_fifo.mem_q[1])
  `START(tag_fifo_mem2, u_tag_fifo.mem_q[2])
  `START(tag_fifo_mem3, u_tag_fifo.mem_q[3])

  // Segment FIFOs
  `SAME(seg_fifo_rd_ptr, u_seg_fifo.rd_ptr_q)
  `SAME(seg_fifo_wr_ptr, u_seg_fifo.wr_ptr_q)
  `SAME(seg_fifo_count, u_seg_fifo.count_q)
  `START(seg_fifo_entry0, u_seg_fifo.gen_gated.gen_entry[0].entry_q)
  `START(seg_fifo_entry1, u_seg_fifo.gen_gated.gen_entry[1].entry_q)
  `START(seg_fifo_gate0, u_seg_fifo.gen_gated.gen_entry[0].u_gate.en_latched)
  `START(seg_fifo_gate1, u_seg_fifo.gen_gated.gen_entry[1].u_gate.en_latched)
  `SAME(parse_fifo_rd_ptr, u_parse_fifo.rd_ptr_q)
  `SAME(parse_fifo_wr_ptr, u_parse_fifo.wr_ptr_q)
  `SAME(parse_fifo_count, u_parse_fifo.count_q)
  `START(parse_fifo_entry0, u_parse_fifo.gen_gated.gen_entry[0].entry_q)
  `START(parse_fifo_entry1, u_parse_fifo.gen_gated.gen_entry[1].entry_q)
  `START(parse_fifo_gate0, u_parse_fifo.gen_gated.gen_entry[0].u_gate.en_latched)
  `START(parse_fifo_gate1, u_parse_fifo.gen_gated.gen_entry[1].u_gate.en_latched)

  `undef SAME
  `undef START

  // The mutated register may differ only while no walk is live. A start
  // clears it in both copies as live_q rises, and nothing reads it while
  // live_q is low.
  always_comb begin
    parse_left : assert ((u_original.parse_left_q == u_mutant.parse_left_q) || !u_original.live_q);
  end

endmodule
