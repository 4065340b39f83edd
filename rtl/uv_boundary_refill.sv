// Refill reader of the boundary manager. Each stream reads the spill regions of
// its coming sequences ahead of the array, first the one-beat best record at
// the region's end, then the column beats in bursts of up to 16. Landing room
// is reserved per stream before a request goes out, so data is always taken and
// one stream never waits behind the other.
`include "uv_assert.svh"

module uv_boundary_refill
  import uv_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic job_stop_i,
    input logic issue_en_i,
    input logic [AddrW-1:0] spill_base_i,

    // Regions to fetch, in sequence order per stream
    input  logic [          1:0] lookup_push_i,
    input  logic [SpillOffW-1:0] lookup_off_i,
    input  logic [  SeqLenW-1:0] lookup_len_i,
    output logic [          1:0] lookup_full_o,

    // DMA read client
    output logic          req_valid_o,
    input  logic          req_ready_i,
    output uv_dma_req_t   req_o,
    input  logic          data_valid_i,
    output logic          data_ready_o,
    input  uv_dma_rdata_t data_i,

    // Input side
    output logic [1:0]            column_valid_o,
    output logic [1:0][DataW-1:0] column_o,
    input  logic [1:0]            column_pop_i,
    output logic [1:0]            carry_valid_o,
    input  logic [1:0]            carry_pop_i,

    // Records into the carry store as they land
    output logic                   carry_push_o,
    output logic                   carry_stream_o,
    output logic [ColW+ScoreW-1:0] carry_data_o,

    output logic bus_err_o,
    output logic idle_o
);

  localparam int unsigned HalfW = SpillOffW / 2;
  localparam int unsigned PageBeatW = $clog2(PageBytes / BeatBytes);
  localparam int unsigned RegionW = SeqLenW - 1;
  localparam int unsigned SizeW = BurstLenW + 1;
  localparam int unsigned LookupDepth = 4;
  localparam int unsigned LookupCountW = $clog2(LookupDepth + 1);
  localparam int unsigned LandDepth = 64;
  localparam int unsigned LandPtrW = $clog2(LandDepth);
  localparam int unsigned LandCountW = $clog2(LandDepth + 1);
  localparam int unsigned CarryDepth = 4;
  localparam int unsigned CarryCountW = $clog2(CarryDepth + 1);
  localparam int unsigned TagCountW = $clog2(MaxReadsOutstanding + 1);
  localparam int unsigned ColOffset = 16;

  typedef enum logic [1:0] {
    FETCH_IDLE,
    FETCH_SETUP,
    FETCH_CARRY,
    FETCH_COLUMNS
  } fetch_state_e;

  typedef struct packed {
    logic [SpillOffW-1:0] addr;
    logic [SeqLenW-1:0]   len;
  } lookup_t;

  typedef struct packed {
    logic stream;
    logic carry;
  } tag_t;

  // Request register shared by both streams
  logic                                           req_valid_q;
  logic         [SpillOffW-1:0]                   req_off_q;
  logic         [BurstLenW-1:0]                   req_len_q;
  logic                                           last_grant_q;
  logic         [          1:0]                   want;
  logic         [          1:0]                   grant;
  logic                                           req_free;

  // Outstanding bursts in issue order
  logic                                           tag_ready;
  logic                                           tag_valid;
  tag_t                                           tag_head;
  logic         [TagCountW-1:0]                   tag_count;
  logic                                           tag_pop;
  logic                                           land_carry;
  logic         [          1:0]                   land_column;

  logic         [          1:0][       SizeW-1:0] size;
  logic         [          1:0][   SpillOffW-1:0] burst_addr;

  // Per-stream fetch walk
  fetch_state_e [          1:0]                   state_q;
  logic         [          1:0][   SpillOffW-1:0] cur_q;
  logic         [          1:0][     RegionW-1:0] left_q;
  logic         [          1:0][   SpillOffW-1:0] carry_addr_q;
  logic         [          1:0][  LandCountW-1:0] land_resv_q;
  logic         [          1:0][ CarryCountW-1:0] carry_resv_q;

  logic         [          1:0]                   lookup_valid;
  lookup_t      [          1:0]                   lookup_head;
  logic         [          1:0]                   lookup_pop;
  logic         [          1:0][LookupCountW-1:0] lookup_count;
  logic         [          1:0]                   lookup_ready;

  // Beats of a region split at 16 beats and at 4 KB pages
  for (genvar s = 0; s < 2; s++) begin : gen_size
    always_comb begin
      logic [PageBeatW:0] room;
      room = (PageBeatW + 1)'(1 << PageBeatW) - {1'b0, cur_q[s][PageBeatW-1:0]};
      size[s] = SizeW'(BurstMax);
      if (left_q[s] < RegionW'(size[s])) begin
        size[s] = left_q[s][SizeW-1:0];
      end
      if (room < (PageBeatW + 1)'(size[s])) begin
        size[s] = room[SizeW-1:0];
      end
    end
  end

  // What each stream can ask for now
  for (genvar s = 0; s < 2; s++) begin : gen_want
    always_comb begin
      want[s] = 1'b0;
      burst_addr[s] = cur_q[s];
      if (issue_en_i && !job_stop_i && tag_ready) begin
        if (state_q[s] == FETCH_CARRY) begin
          want[s] = (carry_resv_q[s] != CarryCountW'(CarryDepth));
          burst_addr[s] = carry_addr_q[s];
        end else if (state_q[s] == FETCH_COLUMNS) begin
          want[s] = ((LandCountW + 1)'(land_resv_q[s]) + (LandCountW + 1)'(size[s]) <=
                     (LandCountW + 1)'(LandDepth));
        end
      end
    end
  end

  // Alternate between the streams when both are waiting
  assign req_free = !req_valid_q || req_ready_i;

  always_comb begin
    grant = '0;
    if (req_free) begin
      if (want[0] && (!want[1] || last_grant_q)) begin
        grant[0] = 1'b1;
      end else if (want[1]) begin
        grant[1] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q  <= 1'b0;
      last_grant_q <= 1'b0;
    end else begin
      if (|grant) begin
        req_valid_q  <= 1'b1;
        last_grant_q <= grant[1];
      end else if (req_ready_i) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (|grant) begin
      req_off_q <= burst_addr[grant[1]];
      req_len_q <= (state_q[grant[1]] == FETCH_CARRY) ? '0 : BurstLenW'(size[grant[1]] - 1'b1);
    end
  end

  assign req_valid_o = req_valid_q;
  assign req_o.addr  = spill_base_i + AddrW'({req_off_q, BeatOffW'(0)});
  assign req_o.len   = req_len_q;

  // Region list and fetch walk per stream
  for (genvar s = 0; s < 2; s++) begin : gen_fetch
    uv_fifo #(
        .Width($bits(lookup_t)),
        .Depth(LookupDepth)
    ) u_lookup (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (job_stop_i),
        .in_valid_i (lookup_push_i[s]),
        .in_ready_o (lookup_ready[s]),
        .in_data_i  (lookup_t'{addr: lookup_off_i, len: lookup_len_i}),
        .out_valid_o(lookup_valid[s]),
        .out_ready_i(lookup_pop[s]),
        .out_data_o (lookup_head[s]),
        .count_o    (lookup_count[s])
    );

    assign lookup_full_o[s] = (lookup_count[s] == LookupCountW'(LookupDepth));
    assign lookup_pop[s] = (state_q[s] == FETCH_IDLE) && lookup_valid[s] && !job_stop_i;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q[s] <= FETCH_IDLE;
      end else if (job_stop_i) begin
        state_q[s] <= FETCH_IDLE;
      end else begin
        unique case (state_q[s])
          FETCH_IDLE: begin
            if (lookup_pop[s]) begin
              state_q[s] <= FETCH_SETUP;
            end
          end
          FETCH_SETUP: state_q[s] <= FETCH_CARRY;
          FETCH_CARRY: begin
            if (grant[s]) begin
              state_q[s] <= FETCH_COLUMNS;
            end
          end
          FETCH_COLUMNS: begin
            if (grant[s] && (left_q[s] == RegionW'(size[s]))) begin
              state_q[s] <= FETCH_IDLE;
            end
          end
          default: state_q[s] <= FETCH_IDLE;
        endcase
      end
    end

    // Column beats are ceil(L/4), and the record follows them. The record
    // address is added in two halves over the setup cycle for timing.
    always_ff @(posedge clk_i) begin
      if (lookup_pop[s]) begin
        cur_q[s]  <= lookup_head[s].addr;
        left_q[s] <= RegionW'(((SeqLenW + 1)'(lookup_head[s].len) + (SeqLenW + 1)'(3)) >> 2);
      end else if (grant[s] && (state_q[s] == FETCH_COLUMNS)) begin
        cur_q[s]  <= cur_q[s] + SpillOffW'(size[s]);
        left_q[s] <= left_q[s] - RegionW'(size[s]);
      end
      if (state_q[s] == FETCH_SETUP) begin
        logic [HalfW:0] low;
        logic [SpillOffW-HalfW-1:0] high;
        low  = {1'b0, cur_q[s][HalfW-1:0]} + (HalfW + 1)'(left_q[s]);
        high = cur_q[s][SpillOffW-1:HalfW];
        if (low[HalfW]) begin
          high = high + 1'b1;
        end
        carry_addr_q[s] <= {high, low[HalfW-1:0]};
      end
    end
  end

  // Tags of issued bursts, popped on each burst's last beat
  uv_fifo #(
      .Width($bits(tag_t)),
      .Depth(MaxReadsOutstanding)
  ) u_tags (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (|grant),
      .in_ready_o (tag_ready),
      .in_data_i  (tag_t'{stream: grant[1], carry: state_q[grant[1]] == FETCH_CARRY}),
      .out_valid_o(tag_valid),
      .out_ready_i(tag_pop),
      .out_data_o (tag_head),
      .count_o    (tag_count)
  );

  // Data is always taken. After a job stop it is dropped.
  assign data_ready_o = 1'b1;
  assign tag_pop = data_valid_i && data_i.last;
  assign land_carry = data_valid_i && !job_stop_i && tag_head.carry;
  assign land_column[0] = data_valid_i && !job_stop_i && !tag_head.carry && !tag_head.stream;
  assign land_column[1] = data_valid_i && !job_stop_i && !tag_head.carry && tag_head.stream;
  assign bus_err_o = data_valid_i && data_i.err;

  // Records go straight to the carry store, which holds them in sequence order
  // beside the side store. Best score in bits 9:0, its end column in bits 31:16.
  assign carry_push_o = land_carry;
  assign carry_stream_o = tag_head.stream;
  assign carry_data_o = {data_i.data[ColOffset+:ColW], data_i.data[ScoreW-1:0]};

  // Landing per stream: records counted until their sequence enters, column beats in a RAM whose
  // read register holds the beat in use. The next beat is read the cycle after
  // a pop, to keep the advance decision off the RAM's read enable. The stream
  // takes its next column two cycles after a pop at the earliest, so the new
  // beat is there in time.
  for (genvar s = 0; s < 2; s++) begin : gen_land
    logic [   LandPtrW-1:0] wr_ptr_q;
    logic [   LandPtrW-1:0] rd_ptr_q;
    logic [ LandCountW-1:0] landed_q;
    logic                   held_q;
    logic                   rd_en;
    logic [CarryCountW-1:0] carry_count_q;

    assign rd_en = (landed_q != '0) && !held_q && !job_stop_i;

    uv_ram_1r1w #(
        .Width(DataW),
        .Depth(LandDepth)
    ) u_land (
        .clk_i    (clk_i),
        .wr_en_i  (land_column[s]),
        .wr_addr_i(wr_ptr_q),
        .wr_data_i(data_i.data),
        .rd_en_i  (rd_en),
        .rd_addr_i(rd_ptr_q),
        .rd_data_o(column_o[s])
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_ptr_q <= '0;
        rd_ptr_q <= '0;
        landed_q <= '0;
        held_q <= 1'b0;
        carry_count_q <= '0;
        land_resv_q[s] <= '0;
        carry_resv_q[s] <= '0;
      end else if (job_stop_i) begin
        wr_ptr_q <= '0;
        rd_ptr_q <= '0;
        landed_q <= '0;
        held_q <= 1'b0;
        carry_count_q <= '0;
        land_resv_q[s] <= '0;
        carry_resv_q[s] <= '0;
      end else begin
        if (land_column[s]) begin
          wr_ptr_q <= wr_ptr_q + 1'b1;
        end
        if (rd_en) begin
          rd_ptr_q <= rd_ptr_q + 1'b1;
        end
        landed_q <= landed_q + LandCountW'(land_column[s]) - LandCountW'(rd_en);
        if (rd_en) begin
          held_q <= 1'b1;
        end else if (column_pop_i[s]) begin
          held_q <= 1'b0;
        end
        carry_count_q <= carry_count_q +
            CarryCountW'(land_carry && (tag_head.stream == 1'(s))) - CarryCountW'(carry_pop_i[s]);
        land_resv_q[s] <= land_resv_q[s] -
            LandCountW'(column_pop_i[s]) +
            ((grant[s] && state_q[s] == FETCH_COLUMNS) ? LandCountW'(size[s]) : '0);
        carry_resv_q[s] <= carry_resv_q[s] - CarryCountW'(carry_pop_i[s]) +
            CarryCountW'(grant[s] && state_q[s] == FETCH_CARRY);
      end
    end

    assign column_valid_o[s] = held_q;
    assign carry_valid_o[s]  = (carry_count_q != '0);

    `UV_ASSERT(LandedInReserve, landed_q + LandCountW'(held_q) <= land_resv_q[s])
    `UV_ASSERT(ReserveInRange, land_resv_q[s] <= LandCountW'(LandDepth))
    `UV_ASSERT(CarryInReserve, carry_count_q <= carry_resv_q[s])
    `UV_ASSERT(PopNeedsColumn, column_pop_i[s] |-> column_valid_o[s])
    `UV_ASSERT(PopNeedsCarry, carry_pop_i[s] |-> carry_valid_o[s])
    `UV_ASSERT(LookupRoom, lookup_push_i[s] |-> lookup_ready[s])
  end

  // Idle once every issued burst has returned
  assign idle_o = !req_valid_q && !tag_valid && (state_q == {FETCH_IDLE, FETCH_IDLE}) &&
      (lookup_count == '0);

  logic unused;
  assign unused = ^{tag_count, data_i.data[DataW-1:ColOffset+ColW],
                    data_i.data[ColOffset-1:ScoreW]};

  `UV_ASSERT_HANDSHAKE(ReqHandshake, req_valid_o, req_ready_i, req_o)
  `UV_ASSERT(DataExpected, data_valid_i |-> tag_valid)
  `UV_ASSERT(CarryBurstOneBeat, data_valid_i && tag_head.carry |-> data_i.last)
  `UV_ASSERT(
      ReqNoPageCross,
      req_valid_o |-> ({1'b0, req_o.addr[PageBeatW+BeatOffW-1:BeatOffW]} + (PageBeatW + 1)'(req_o.len)) < (PageBeatW + 1)'(1 << PageBeatW))
  `UV_ASSERT(TagsInLimit, tag_count <= TagCountW'(MaxReadsOutstanding))
  `UV_ASSERT(OneGrant, $onehot0(grant))
  `UV_ASSERT_KNOWN(ReqValidKnown, req_valid_o)
  `UV_ASSERT_KNOWN(ColumnValidKnown, column_valid_o)
  `UV_ASSERT_KNOWN(CarryValidKnown, carry_valid_o)

endmodule
