// Query table checks and group bits of a packed job. The loader hands us the
// table beats in order, one entry per beat, and we check the address, the
// length and the running group total of each. A passing entry takes its
// groups after those of the entries before it and its threshold goes to the
// hit filter, so after the last entry the group bits and the active row count
// of the pass are complete.
`include "uv_assert.svh"

module uv_profile_table
  import uv_pkg::*;
#(
    parameter  uv_build_e   Build     = BUILD_PROTEIN,
    localparam int unsigned Pes       = build_pes(Build),
    localparam int unsigned RowCountW = $clog2(Pes + 1)
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      clear_i,
    input  logic            [       PackedCountW-1:0] query_count_i,
    input  logic                                      entry_valid_i,
    input  uv_query_entry_t                           entry_i,
    output logic                                      entry_ok_o,
    output uv_err_e                                   entry_code_o,
    output logic                                      done_o,
    output logic            [          RowCountW-1:0] group_rows_o,
    output uv_group_cfg_t   [        QueryGroups-1:0] group_cfg_o,
    output logic            [$clog2(PesNucleotide):0] packed_rows_o,
    output logic                                      threshold_valid_o,
    output uv_query_idx_t                             threshold_query_o,
    output logic            [             ScoreW-1:0] threshold_value_o
);

  localparam int unsigned GroupPes = Pes / QueryGroups;
  localparam int unsigned GroupShift = $clog2(GroupPes);
  localparam int unsigned GroupCountW = $clog2(QueryGroups + 1);
  localparam int unsigned GroupSumW = GroupCountW + 1;
  localparam int unsigned PackedRowsW = $clog2(PesNucleotide) + 1;

  logic          [PackedCountW-1:0] index_q;
  logic          [ GroupCountW-1:0] total_q;
  logic          [   RowCountW-1:0] rows_q;
  uv_group_cfg_t [ QueryGroups-1:0] group_cfg_q;
  logic          [ PackedRowsW-1:0] packed_rows_q;
  logic                             threshold_valid_q;
  uv_query_idx_t                    threshold_query_q;
  logic          [      ScoreW-1:0] threshold_value_q;

  // Entry checks, in the order the specification gives them
  logic                             addr_bad;
  logic                             len_zero;
  logic                             len_over;
  logic          [   RowCountW-1:0] len;
  logic          [   GroupSumW-1:0] groups;
  logic          [   GroupSumW-1:0] total_next;
  logic                             total_over;

  assign addr_bad = entry_i.addr[BeatOffW-1:0] != '0;
  assign len_zero = entry_i.len == '0;
  assign len_over = entry_i.len > QueryEntryLenW'(Pes);
  assign len = RowCountW'(entry_i.len);
  assign groups = GroupSumW'((len + RowCountW'(GroupPes - 1)) >> GroupShift);
  assign total_next = GroupSumW'(total_q) + groups;
  assign total_over = len_over || (total_next > GroupSumW'(QueryGroups));

  always_comb begin
    entry_code_o = ERR_NONE;
    if (addr_bad) begin
      entry_code_o = ERR_BAD_DESCRIPTOR;
    end else if (len_zero || total_over) begin
      entry_code_o = ERR_BAD_LENGTH;
    end
  end

  assign entry_ok_o = (entry_code_o == ERR_NONE);
  assign done_o = (index_q == query_count_i);

  // Groups of a passing entry, from the total so far up
  logic take;
  uv_group_cfg_t [QueryGroups-1:0] group_cfg_d;

  assign take = entry_valid_i && entry_ok_o;

  always_comb begin
    group_cfg_d = group_cfg_q;
    for (int unsigned g = 0; g < QueryGroups; g++) begin
      if (GroupSumW'(g) >= GroupSumW'(total_q) && GroupSumW'(g) < total_next) begin
        group_cfg_d[g].start = (GroupSumW'(g) == GroupSumW'(total_q));
        group_cfg_d[g].finish = (GroupSumW'(g) + 1'b1 == total_next);
        group_cfg_d[g].last_active = !group_cfg_d[g].finish || (len[GroupShift-1:0] == '0);
        group_cfg_d[g].query = uv_query_idx_t'(index_q);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q           <= '0;
      total_q           <= '0;
      rows_q            <= '0;
      group_cfg_q       <= '0;
      packed_rows_q     <= '0;
      threshold_valid_q <= 1'b0;
      threshold_query_q <= '0;
      threshold_value_q <= '0;
    end else begin
      threshold_valid_q <= take;
      if (clear_i) begin
        index_q       <= '0;
        total_q       <= '0;
        rows_q        <= '0;
        group_cfg_q   <= '0;
        packed_rows_q <= '0;
      end else if (take) begin
        index_q           <= index_q + 1'b1;
        total_q           <= GroupCountW'(total_next);
        rows_q            <= RowCountW'(total_next << GroupShift);
        group_cfg_q       <= group_cfg_d;
        packed_rows_q     <= packed_rows_q + PackedRowsW'(len);
        threshold_query_q <= uv_query_idx_t'(index_q);
        threshold_value_q <= entry_i.threshold;
      end
    end
  end

  assign group_rows_o = rows_q;
  assign group_cfg_o = group_cfg_q;
  assign packed_rows_o = packed_rows_q;
  assign threshold_valid_o = threshold_valid_q;
  assign threshold_query_o = threshold_query_q;
  assign threshold_value_o = threshold_value_q;

  logic unused_entry;
  assign unused_entry = ^{entry_i.rsvd_106, entry_i.rsvd_80, entry_i.rsvd_48,
                          entry_i.addr[AddrW-1:BeatOffW]};

  // Bounds of the table state
  `UV_ASSERT(GroupTotalBound, total_q <= GroupCountW'(QueryGroups))
  `UV_ASSERT(RowsMatchTotal, rows_q == RowCountW'(total_q << GroupShift))
  `UV_ASSERT(PackedRowsWithinGroups, packed_rows_q <= PackedRowsW'(rows_q))
  `UV_ASSERT(EntryWithinTable, entry_valid_i |-> (index_q < query_count_i))
  `UV_ASSERT(
      QueryCountRange,
      entry_valid_i |-> (query_count_i != '0) && (query_count_i <= PackedCountW'(MaxQueries)))
  `UV_ASSERT(NoEntryOnClear, !(clear_i && entry_valid_i))
  `UV_ASSERT(GroupsFromZero, done_o && index_q != '0 |-> group_cfg_q[0].start)
  `UV_ASSERT_KNOWN(TableKnown, {entry_ok_o, done_o, threshold_valid_o})

endmodule
