// Traceback strip row load
`include "uv_assert.svh"

// Loads a strip's 32 query rows, one per cycle, with the rows past the end of
// the pass inactive. Nucleotide rows go down the engine's own chain element 0
// first. Protein rows go to the profile loader element 31 first, and the
// strip may start once the array has shifted all 32.
module uv_traceback_row_load
  import uv_pkg::*;
#(
    parameter  uv_build_e   Build   = BUILD_PROTEIN,
    localparam int unsigned RowBits = row_bits(Build)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Rows of the strip while loading, cleared when a pass or strip begins
    input  logic              load_i,
    input  logic              run_i,
    input  logic              clear_i,
    input  logic [TbPeIdxW:0] rows_i,
    output logic              done_o,

    input  logic            query_code_valid_i,
    output logic            query_code_ready_o,
    input  logic [ResW-1:0] query_code_i,

    // Nucleotide rows into the chain
    output logic               row_shift_o,
    output logic [RowBits-1:0] row_o,

    // Protein rows borrowed from the array
    output logic            tb_row_valid_o,
    input  logic            tb_row_ready_i,
    output logic [ResW-1:0] tb_row_code_o,
    output logic            tb_row_active_o,
    input  logic            tb_row_shifted_i
);

  localparam bit IsNuc = (Build == BUILD_NUCLEOTIDE);
  localparam logic [TbPeIdxW:0] AllRows = (TbPeIdxW + 1)'(TbPes);

  logic [TbPeIdxW:0] load_q;
  logic              pending_q;
  logic              active_q;
  logic [  ResW-1:0] code_q;
  logic [TbPeIdxW:0] shifted_q;
  logic              take;
  logic              inactive;

  if (IsNuc) begin : g_nuc_row
    uv_nuc_row_t nuc_row;

    assign inactive = (load_q >= rows_i);
    assign take = load_i && (load_q < AllRows) && (inactive || query_code_valid_i);
    assign query_code_ready_o = load_i && (load_q < rows_i);
    assign row_shift_o = pending_q;
    assign done_o = (load_q == AllRows) && !pending_q;
    assign nuc_row.active = active_q;
    assign nuc_row.code = code_q[NucResW-1:0];
    assign row_o = RowBits'(nuc_row);

    assign tb_row_valid_o = 1'b0;
    assign tb_row_code_o = '0;
    assign tb_row_active_o = 1'b0;

    logic unused_row;
    assign unused_row = ^{tb_row_ready_i, tb_row_shifted_i, shifted_q, code_q[ResW-1:NucResW]};
  end else begin : g_prot_row
    assign inactive = (load_q < AllRows - rows_i);
    assign tb_row_valid_o = load_i && (load_q < AllRows) && (inactive || query_code_valid_i);
    assign tb_row_code_o = inactive ? '0 : query_code_i;
    assign tb_row_active_o = !inactive;
    assign take = tb_row_valid_o && tb_row_ready_i;
    assign query_code_ready_o = take && !inactive;
    assign row_shift_o = 1'b0;
    assign row_o = '0;
    assign done_o = (load_q == AllRows) && (shifted_q == AllRows);

    logic unused_row;
    assign unused_row = ^{active_q, code_q};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q    <= '0;
      pending_q <= 1'b0;
      shifted_q <= '0;
    end else begin
      pending_q <= take;
      if (clear_i || flush_i) begin
        load_q    <= '0;
        shifted_q <= '0;
      end else begin
        if (take) begin
          load_q <= load_q + 1'b1;
        end
        if (tb_row_shifted_i) begin
          shifted_q <= shifted_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      active_q <= !inactive;
      code_q   <= query_code_i;
    end
  end

  `UV_ASSERT(RowsLoaded, run_i |-> !pending_q)
  `UV_ASSERT(ShiftsCounted, shifted_q <= AllRows)
  `UV_ASSERT(ShiftsFollowRows,
             tb_row_shifted_i |-> (shifted_q < load_q + (TbPeIdxW + 1)'(take)) || IsNuc)
  // A row on offer may be withdrawn only by a job stop, which the profile
  // loader sees in the same cycle
  `UV_ASSERT_HANDSHAKE_STOP(RowHandshake, tb_row_valid_o, tb_row_ready_i, {
                            tb_row_code_o, tb_row_active_o}, flush_i)

endmodule
