// Traceback work list
`include "uv_assert.svh"

// Reads the job's records back from slot 1 of the result ring once the ring
// writes have their B responses, and holds the pair being traced. When the
// engine asks for the next pair, the two beats of its record go straight into
// the pair register, so nothing of the next record is kept while a pair runs.
module uv_traceback_list
  import uv_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input logic                       start_i,
    input logic       [RingSizeW-1:0] rec_count_i,
    input logic                       rec_idle_i,
    input logic       [    AddrW-1:0] ring_base_i,
    input uv_tb_sel_e                 tb_sel_i,

    input  logic        next_i,
    output logic        taken_o,
    output logic        empty_o,
    output uv_tb_pair_t pair_o,

    output logic                    req_valid_o,
    input  logic                    req_ready_i,
    input  logic                    req_held_i,
    output uv_dma_req_t             req_o,
    input  logic                    land_valid_i,
    input  logic        [DataW-1:0] land_data_i,

    output logic idle_o
);

  localparam int unsigned ListChunk = 1 << (TbBeatCountW - 2);

  logic                            wait_q;
  logic            [RingSizeW-1:0] left_q;
  logic            [RingSizeW-1:0] pending_q;
  logic            [    AddrW-1:0] addr_q;
  logic                            half_q;
  logic                            selected_q;
  uv_query_idx_t                   query_q;
  uv_strand_e                      strand_q;
  logic            [  SeqLenW-1:0] seq_len_q;
  logic            [ DbIndexW-1:0] db_index_q;
  logic            [    AddrW-1:0] seq_addr_q;

  logic                            push;
  uv_tb_read_cmd_t                 cmd;
  logic                            cmd_ready;
  logic            [RingSizeW-1:0] records;
  logic                            beat_valid;
  logic                            beat_ready;
  logic            [    DataW-1:0] beat;
  uv_hit_rec_t                     rec;

  // Read commands of at most ListChunk records
  assign records = (left_q > RingSizeW'(ListChunk)) ? RingSizeW'(ListChunk) : left_q;
  assign cmd = '{addr: addr_q, beats: TbBeatCountW'(records) << 1, down: 1'b0};
  assign push = !wait_q && !flush_i && (left_q != '0) && cmd_ready;

  uv_traceback_reader #(
      .Depth(32)
  ) u_reader (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .cmd_valid_i (push),
      .cmd_ready_o (cmd_ready),
      .cmd_i       (cmd),
      .limit_en_i  (1'b0),
      .limit_i     ('0),
      .req_valid_o (req_valid_o),
      .req_ready_i (req_ready_i),
      .req_held_i  (req_held_i),
      .req_o       (req_o),
      .land_valid_i(land_valid_i),
      .land_data_i (land_data_i),
      .beat_valid_o(beat_valid),
      .beat_ready_i(beat_ready),
      .beat_o      (beat),
      .idle_o      (idle_o)
  );

  // The beat sits in both halves, so each field is read from its own half
  assign rec = uv_hit_rec_t'({beat, beat});
  assign beat_ready = next_i;
  assign taken_o = next_i && beat_valid && half_q;
  assign empty_o = !wait_q && (pending_q == '0);

  // Counts and addresses. The list starts at slot 1, and the ring base was
  // taken at the start, so the ring base port reaches no adder.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q     <= 1'b0;
      left_q     <= '0;
      pending_q  <= '0;
      addr_q     <= '0;
      half_q     <= 1'b0;
      selected_q <= 1'b0;
      query_q    <= '0;
      strand_q   <= STRAND_FWD;
    end else if (flush_i) begin
      wait_q    <= 1'b0;
      left_q    <= '0;
      pending_q <= '0;
      half_q    <= 1'b0;
    end else begin
      if (start_i) begin
        wait_q    <= 1'b1;
        left_q    <= rec_count_i;
        pending_q <= rec_count_i;
        addr_q    <= ring_base_i;
        half_q    <= 1'b0;
      end else if (wait_q) begin
        if (rec_idle_i) begin
          wait_q <= 1'b0;
          addr_q <= addr_q + AddrW'(RecBytes);
        end
      end else if (push) begin
        left_q <= left_q - records;
        addr_q <= addr_q + (AddrW'(records) << $clog2(RecBytes));
      end

      // Pair
      if (beat_valid && beat_ready) begin
        half_q <= !half_q;
        if (!half_q) begin
          selected_q <= (tb_sel_i == TB_HITS && rec.rec_type == REC_HIT) ||
              (tb_sel_i == TB_TOPLIST && rec.rec_type == REC_LIST);
          query_q <= rec.query;
          strand_q <= rec.strand;
        end else begin
          pending_q <= pending_q - 1'b1;
        end
      end
    end
  end

  // Pair data, used only once its record is taken
  always_ff @(posedge clk_i) begin
    if (beat_valid && beat_ready) begin
      if (!half_q) begin
        seq_len_q  <= rec.seq_len;
        db_index_q <= rec.db_index;
      end else begin
        seq_addr_q <= rec.seq_addr;
      end
    end
  end

  assign pair_o = '{
          selected: selected_q,
          query: query_q,
          strand: strand_q,
          seq_len: seq_len_q,
          db_index: db_index_q,
          seq_addr: seq_addr_q
      };

  logic unused;
  assign unused = ^rec;

  `UV_ASSERT(StartWhenIdle, start_i |-> !wait_q && (left_q == '0) && (pending_q == '0))
  `UV_ASSERT(BeatsOfTheList, beat_valid |-> (pending_q != '0))
  `UV_ASSERT(TakenWhenAsked, taken_o |-> next_i && !empty_o)
  `UV_ASSERT(NothingBeforeRing, wait_q |-> !push && !beat_valid)

endmodule
