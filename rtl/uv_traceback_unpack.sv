// Traceback residue unpacking
`include "uv_assert.svh"

module uv_traceback_unpack
  import uv_pkg::*;
#(
    parameter uv_build_e   Build  = BUILD_PROTEIN,
    // Widest code count of a command
    parameter int unsigned CountW = TbBeatCountW
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input  logic              cmd_valid_i,
    output logic              cmd_ready_o,
    input  uv_tb_unpack_cmd_t cmd_i,

    input  logic             beat_valid_i,
    output logic             beat_ready_o,
    input  logic [DataW-1:0] beat_i,

    output logic            code_valid_o,
    input  logic            code_ready_i,
    output logic [ResW-1:0] code_o
);

  localparam bit IsNuc = (Build == BUILD_NUCLEOTIDE);
  localparam int unsigned LaneBits = IsNuc ? 4 : 8;
  localparam int unsigned Lanes = DataW / LaneBits;
  localparam logic [TbLaneW-1:0] LastLane = TbLaneW'(Lanes - 1);

  logic                active_q;
  logic [ TbLaneW-1:0] lane_q;
  logic [  CountW-1:0] count_q;
  logic                down_q;
  logic                complement_q;

  logic [LaneBits-1:0] raw;
  logic [    ResW-1:0] code;
  logic                take;
  logic                beat_end;

  assign cmd_ready_o = !active_q && !flush_i;

  always_comb begin
    raw  = beat_i[lane_q*LaneBits+:LaneBits];
    code = ResW'(raw);
    if (IsNuc) begin
      code = ResW'(raw[NucResW-1:0]);
      if (complement_q && raw[NucResW-1:0] != NucN) begin
        code = ResW'(NucT - raw[NucResW-1:0]);
      end
    end
  end

  assign code_valid_o = active_q && beat_valid_i;
  assign code_o = code;
  assign take = code_valid_o && code_ready_i;
  assign beat_end = (down_q ? (lane_q == '0) : (lane_q == LastLane)) || (count_q == 1);
  assign beat_ready_o = take && beat_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      lane_q       <= '0;
      count_q      <= '0;
      down_q       <= 1'b0;
      complement_q <= 1'b0;
    end else if (flush_i) begin
      active_q <= 1'b0;
    end else if (cmd_valid_i && cmd_ready_o) begin
      active_q     <= (cmd_i.count != '0);
      lane_q       <= cmd_i.lane;
      count_q      <= CountW'(cmd_i.count);
      down_q       <= cmd_i.down;
      complement_q <= cmd_i.complement;
    end else if (take) begin
      if (beat_end) begin
        lane_q <= down_q ? LastLane : '0;
      end else begin
        lane_q <= down_q ? lane_q - 1'b1 : lane_q + 1'b1;
      end
      count_q  <= count_q - 1'b1;
      active_q <= (count_q != 1);
    end
  end

  logic unused;
  assign unused = ^{raw, cmd_i.count};

  `UV_ASSERT(CountFits, cmd_valid_i && cmd_ready_o |-> (32'(cmd_i.count) >> CountW) == 0)
  `UV_ASSERT_HANDSHAKE_STOP(CodeHandshake, code_valid_o, code_ready_i, code_o, flush_i)

endmodule
