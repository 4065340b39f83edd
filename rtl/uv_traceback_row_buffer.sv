// Traceback strip boundary kept on chip
`include "uv_assert.svh"

// Holds a strip's bottom row (H and F) for the next strip when the strip is
// narrow enough, in place of the scratch area. Columns are packed four to a
// beat as in the scratch area, and a beat sits at its beat index modulo the
// depth, so a strip may span at most TbRowBeats beats. The next strip's beats
// are read ahead once its command arrives, which the sweep sends only after
// the strip above has drained.
module uv_traceback_row_buffer
  import uv_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input logic                       col_valid_i,
    input logic        [    ColW-1:0] col_i,
    input logic                       col_last_i,
    input logic signed [TbScoreW-1:0] h_i,
    input logic signed [TbScoreW-1:0] f_i,

    input  logic                  cmd_valid_i,
    output logic                  cmd_ready_o,
    input  logic [TbRowBeatW-1:0] first_beat_i,
    input  logic [TbRowBeatW-1:0] last_beat_i,

    output logic             beat_valid_o,
    input  logic             beat_ready_i,
    output logic [DataW-1:0] beat_o,

    output logic idle_o
);

  localparam int unsigned RamAddrW = $clog2(TbRowBeats);
  localparam int unsigned LaneW = 2 * TbScoreW;
  localparam int unsigned PackW = DataW - LaneW;

  // Beat being packed. The last lane closes the beat, so it is never kept.
  logic [     PackW-1:0] pack_q;
  logic [TbRowBeatW-1:0] beat_index;
  logic [           1:0] lane;
  logic                  beat_close;
  logic [     DataW-1:0] beat_data;

  assign beat_index = col_i[ColW-1:2];
  assign lane = col_i[1:0];
  assign beat_close = (lane == 2'd3) || col_last_i;

  always_comb begin
    beat_data = {{f_i, h_i}, pack_q};
    beat_data[lane*LaneW+:LaneW] = {f_i, h_i};
  end

  always_ff @(posedge clk_i) begin
    if (col_valid_i) begin
      pack_q <= beat_data[PackW-1:0];
    end
  end

  // Write stage ahead of the RAM
  logic                wr_en_q;
  logic [RamAddrW-1:0] wr_addr_q;
  logic [   DataW-1:0] wr_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_en_q <= 1'b0;
    end else begin
      wr_en_q <= col_valid_i && beat_close;
    end
  end

  // Address and data are used only with the registered enable
  always_ff @(posedge clk_i) begin
    wr_addr_q <= beat_index[RamAddrW-1:0];
    wr_data_q <= beat_data;
  end

  // Read-ahead, one beat held at the RAM output
  logic                reading_q;
  logic [RamAddrW-1:0] next_q;
  logic [RamAddrW-1:0] left_q;
  logic                held_q;
  logic                rd_en;

  assign cmd_ready_o = !reading_q && !wr_en_q && !flush_i;
  assign rd_en = reading_q && (!held_q || beat_ready_i) && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reading_q <= 1'b0;
      next_q    <= '0;
      left_q    <= '0;
      held_q    <= 1'b0;
    end else if (flush_i) begin
      reading_q <= 1'b0;
      held_q    <= 1'b0;
    end else begin
      if (cmd_valid_i && cmd_ready_o) begin
        reading_q <= 1'b1;
        next_q    <= first_beat_i[RamAddrW-1:0];
        left_q    <= RamAddrW'(last_beat_i - first_beat_i);
      end else if (rd_en) begin
        next_q    <= next_q + 1'b1;
        left_q    <= left_q - 1'b1;
        reading_q <= (left_q != '0);
      end
      if (rd_en) begin
        held_q <= 1'b1;
      end else if (beat_ready_i) begin
        held_q <= 1'b0;
      end
    end
  end

  uv_ram_1r1w #(
      .Width(DataW),
      .Depth(TbRowBeats)
  ) u_row (
      .clk_i    (clk_i),
      .wr_en_i  (wr_en_q),
      .wr_addr_i(wr_addr_q),
      .wr_data_i(wr_data_q),
      .rd_en_i  (rd_en),
      .rd_addr_i(next_q),
      .rd_data_o(beat_o)
  );

  assign beat_valid_o = held_q;
  assign idle_o = !reading_q && !held_q && !wr_en_q;

  logic unused;
  assign unused = ^{beat_index[TbRowBeatW-1:RamAddrW], first_beat_i[TbRowBeatW-1:RamAddrW]};

  `UV_ASSERT(CommandInOrder, cmd_valid_i && cmd_ready_o |-> (last_beat_i >= first_beat_i))
  `UV_ASSERT(CommandFits,
             cmd_valid_i && cmd_ready_o |-> (last_beat_i - first_beat_i < TbRowBeatW'(TbRowBeats)))
  `UV_ASSERT(TakenWhenHeld, beat_ready_i |-> held_q)
  // A read and a write of one address in a cycle means the strip wrapped the RAM
  `UV_ASSERT(NoWrapAround, !(rd_en && wr_en_q && (next_q == wr_addr_q)))

endmodule
