// Traceback query and residue streams
`include "uv_assert.svh"

// Reads the query rows and the residues of the strips ahead of the element
// chain. Each stream walks the strips on a counter of its own, forms a read
// command and an unpacking command per strip, and hands out one code per
// cycle. The unpacking commands of the next strips wait in a small FIFO, so
// their reads go out while the chain still works on the strip before.
module uv_traceback_fetch
  import uv_pkg::*;
#(
    parameter uv_build_e Build = BUILD_PROTEIN
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input logic                       start_i,
    input logic        [TbStripW-1:0] start_strip_i,
    input uv_tb_pass_t                pass_i,
    input logic                       working_i,
    input logic        [TbStripW-1:0] strips_i,
    input logic        [   AddrW-1:0] query_addr_i,

    // Read streams: query, residues
    output logic        [      1:0] rd_req_valid_o,
    input  logic        [      1:0] rd_req_ready_i,
    input  logic        [      1:0] rd_req_held_i,
    output uv_dma_req_t [      1:0] rd_req_o,
    input  logic        [      1:0] land_valid_i,
    input  logic        [DataW-1:0] land_data_i,

    output logic            query_code_valid_o,
    input  logic            query_code_ready_i,
    output logic [ResW-1:0] query_code_o,

    output logic            res_code_valid_o,
    input  logic            res_code_ready_i,
    output logic [ResW-1:0] res_code_o,

    output logic idle_o
);

  localparam bit IsNuc = (Build == BUILD_NUCLEOTIDE);
  localparam int unsigned LaneShift = IsNuc ? 5 : 4;

  localparam int unsigned QueryIdx = 0;
  localparam int unsigned ResIdx = 1;

  // A beat keeps one code per lane in the low bits, and only those land
  localparam int unsigned LaneBits = IsNuc ? 4 : 8;
  localparam int unsigned KeepBits = IsNuc ? NucResW : ResW;
  localparam int unsigned Lanes = DataW / LaneBits;

  // Stream commands hold a beat offset from the stream's base, and the base
  // is added on the way into the reader. The query of a strip spans at most
  // three beats and its unpacking counts at most 32 codes.
  localparam int unsigned QueryOffW = QueryLenW + 1 - LaneShift;
  localparam int unsigned ResOffW = ColW + 2 - LaneShift;
  localparam int unsigned QueryBeatsW = $clog2(TbPes / Lanes + 2);
  localparam int unsigned ResBeatsW = ColW + 1 - LaneShift;
  localparam int unsigned QueryCountW = TbPeIdxW + 1;

  typedef struct packed {
    logic [QueryOffW-1:0]   offset;
    logic [QueryBeatsW-1:0] beats;
    logic                   down;
  } query_cmd_t;

  typedef struct packed {
    logic [ResOffW-1:0]   offset;
    logic [ResBeatsW-1:0] beats;
    logic                 down;
  } res_cmd_t;

  typedef struct packed {
    logic [TbLaneW-1:0]     lane;
    logic [QueryCountW-1:0] count;
    logic                   down;
  } query_unpack_t;

  typedef struct packed {
    logic [ColW+1:0] offset;
    logic [ColW:0]   beats;
  } range_t;

  // Beats of an element range, upward or downward. A downward range is read
  // from the beat above it. The beats follow from the lane of the first
  // element and the count, so neither end of the range is formed.
  function automatic range_t range_of(logic [ColW:0] first, logic [ColW:0] count, logic down);
    range_t range;
    logic [LaneShift-1:0] lane;
    lane = down ? ~first[LaneShift-1:0] : first[LaneShift-1:0];
    range.beats = '0;
    if (count != '0) begin
      range.beats = (((ColW + 1)'(lane) + count - 1'b1) >> LaneShift) + 1'b1;
    end
    range.offset = (ColW + 2)'(first >> LaneShift) + (ColW + 2)'(down);
    return range;
  endfunction

  // Stream commands are formed from registers over two cycles, the strip
  // geometry in the first and the command in the second, so a stream may
  // push only two cycles after its strip counter or the pass changed
  logic              [         1:0] query_settle_q;
  logic              [         1:0] res_settle_q;
  logic                             query_ahead;
  logic                             res_ahead;

  // Query stream

  logic              [TbStripW-1:0] query_strip_q;
  uv_tb_strip_t                     query_geo_q;
  query_cmd_t                       query_cmd_q;
  query_unpack_t                    query_unpack_q;
  logic              [      ColW:0] query_first;
  logic                             query_push;
  range_t                           query_range;
  logic                             query_fits;
  query_cmd_t                       query_cmd;
  uv_tb_read_cmd_t                  query_read;
  query_unpack_t                    query_unpack;
  logic                             query_cmd_ready;
  logic                             query_unpack_ready;
  logic                             query_beat_valid;
  logic                             query_beat_ready;
  logic              [   DataW-1:0] query_beat;
  logic                             query_idle;
  logic                             query_unpack_valid;
  logic                             query_unpack_take;
  query_unpack_t                    query_unpack_head;
  uv_tb_unpack_cmd_t                query_unpack_cmd;
  logic              [         1:0] query_unpack_count;

  // Protein rows go to the array last element first, so the strip's query is read reversed
  logic              [      ColW:0] query_near;
  logic                             query_down;

  assign query_near = pass_i.query_down ?
      (ColW + 1)'(pass_i.query_first) - (ColW + 1)'(query_geo_q.base_row) :
      (ColW + 1)'(pass_i.query_first) + (ColW + 1)'(query_geo_q.base_row);
  assign query_down = pass_i.query_down ^ !IsNuc;
  always_comb begin
    query_first = query_near;
    if (!IsNuc) begin
      query_first = pass_i.query_down ?
          query_near - (ColW + 1)'(query_geo_q.rows) + 1'b1 :
          query_near + (ColW + 1)'(query_geo_q.rows) - 1'b1;
    end
  end
  assign query_range = range_of(query_first, (ColW + 1)'(query_geo_q.rows), query_down);
  assign query_cmd = '{
          offset: QueryOffW'(query_range.offset),
          beats: QueryBeatsW'(query_range.beats),
          down: query_down
      };
  assign query_fits = (query_range.offset >> QueryOffW) == '0 &&
      (query_range.beats >> QueryBeatsW) == '0;
  assign query_unpack = '{
          lane: TbLaneW'(query_first[LaneShift-1:0]),
          count: QueryCountW'(query_geo_q.rows),
          down: query_down
      };
  assign query_ahead = working_i && (query_strip_q < strips_i) && query_settle_q[1];
  assign query_push = query_ahead && query_cmd_ready && query_unpack_ready;

  always_ff @(posedge clk_i) begin
    query_geo_q    <= tb_strip(pass_i, query_strip_q);
    query_cmd_q    <= query_cmd;
    query_unpack_q <= query_unpack;
  end

  assign query_read = '{
          addr: query_addr_i + (AddrW'(query_cmd_q.offset) << BeatOffW),
          beats: TbBeatCountW'(query_cmd_q.beats),
          down: query_cmd_q.down
      };

  // The query lands in a RAM deep enough to take a macro, which costs less
  // than the flops of a shallower one
  uv_traceback_reader #(
      .Depth   (32),
      .LaneBits(LaneBits),
      .KeepBits(KeepBits),
      .BeatsW  (QueryBeatsW)
  ) u_query_reader (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .cmd_valid_i (query_push),
      .cmd_ready_o (query_cmd_ready),
      .cmd_i       (query_read),
      .limit_en_i  (1'b0),
      .limit_i     ('0),
      .req_valid_o (rd_req_valid_o[QueryIdx]),
      .req_ready_i (rd_req_ready_i[QueryIdx]),
      .req_held_i  (rd_req_held_i[QueryIdx]),
      .req_o       (rd_req_o[QueryIdx]),
      .land_valid_i(land_valid_i[QueryIdx]),
      .land_data_i (land_data_i),
      .beat_valid_o(query_beat_valid),
      .beat_ready_i(query_beat_ready),
      .beat_o      (query_beat),
      .idle_o      (query_idle)
  );

  // Commands of the next strips wait here, so their reads go out early
  uv_fifo #(
      .Width($bits(query_unpack_t)),
      .Depth(2)
  ) u_query_unpack_cmds (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (query_push),
      .in_ready_o (query_unpack_ready),
      .in_data_i  (query_unpack_q),
      .out_valid_o(query_unpack_valid),
      .out_ready_i(query_unpack_take),
      .out_data_o (query_unpack_head),
      .count_o    (query_unpack_count)
  );

  assign query_unpack_cmd = '{
          lane: query_unpack_head.lane,
          count: TbBeatCountW'(query_unpack_head.count),
          down: query_unpack_head.down,
          complement: 1'b0
      };

  uv_traceback_unpack #(
      .Build (Build),
      .CountW(QueryCountW)
  ) u_query_unpack (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .cmd_valid_i (query_unpack_valid),
      .cmd_ready_o (query_unpack_take),
      .cmd_i       (query_unpack_cmd),
      .beat_valid_i(query_beat_valid),
      .beat_ready_o(query_beat_ready),
      .beat_i      (query_beat),
      .code_valid_o(query_code_valid_o),
      .code_ready_i(query_code_ready_i),
      .code_o      (query_code_o)
  );

  // Residue stream

  logic              [TbStripW-1:0] res_strip_q;
  uv_tb_strip_t                     res_geo_q;
  res_cmd_t                         res_cmd_q;
  uv_tb_unpack_cmd_t                res_unpack_q;
  logic              [    ColW-1:0] res_first_col;
  logic              [      ColW:0] res_count;
  logic              [      ColW:0] res_first;
  logic                             res_push;
  range_t                           res_range;
  logic                             res_fits;
  res_cmd_t                         res_cmd;
  uv_tb_read_cmd_t                  res_read;
  uv_tb_unpack_cmd_t                res_unpack;
  logic                             res_cmd_ready;
  logic                             res_unpack_ready;
  logic                             res_unpack_valid;
  logic                             res_unpack_take;
  uv_tb_unpack_cmd_t                res_unpack_head;
  logic                             res_beat_valid;
  logic                             res_beat_ready;
  logic              [   DataW-1:0] res_beat;
  logic                             res_idle;
  logic              [         1:0] res_unpack_count;

  // Column 0 is the left border and has no residue
  assign res_first_col = (res_geo_q.first_col == '0) ? ColW'(1) : res_geo_q.first_col;
  assign res_count = (ColW + 1)'(res_geo_q.last_col) - (ColW + 1)'(res_first_col) + 1'b1;
  assign res_first = pass_i.seq_down ?
      (ColW + 1)'(pass_i.seq_first) - (ColW + 1)'(res_first_col - 1'b1) :
      (ColW + 1)'(pass_i.seq_first) + (ColW + 1)'(res_first_col - 1'b1);
  assign res_range = range_of(res_first, res_count, pass_i.seq_down);
  assign res_cmd = '{
          offset: ResOffW'(res_range.offset),
          beats: ResBeatsW'(res_range.beats),
          down: pass_i.seq_down
      };
  assign res_fits = (res_range.offset >> ResOffW) == '0 && (res_range.beats >> ResBeatsW) == '0;
  assign res_unpack = '{
          lane: TbLaneW'(res_first[LaneShift-1:0]),
          count: TbBeatCountW'(res_count),
          down: pass_i.seq_down,
          complement: pass_i.complement
      };
  assign res_ahead = working_i && (res_strip_q < strips_i) && res_settle_q[1];
  assign res_push = res_ahead && res_cmd_ready && res_unpack_ready;

  always_ff @(posedge clk_i) begin
    res_geo_q    <= tb_strip(pass_i, res_strip_q);
    res_cmd_q    <= res_cmd;
    res_unpack_q <= res_unpack;
  end

  assign res_read = '{
          addr: pass_i.seq_base + (AddrW'(res_cmd_q.offset) << BeatOffW),
          beats: TbBeatCountW'(res_cmd_q.beats),
          down: res_cmd_q.down
      };

  // Bursts of 8 beats free the ring in smaller steps, so the first residues
  // of the next strip go out while the last burst of this strip is still
  // read, early enough for a 200-cycle read over the strip switch
  uv_traceback_reader #(
      .Depth   (32),
      .Burst   (8),
      .LaneBits(LaneBits),
      .KeepBits(KeepBits),
      .BeatsW  (ResBeatsW)
  ) u_res_reader (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .cmd_valid_i (res_push),
      .cmd_ready_o (res_cmd_ready),
      .cmd_i       (res_read),
      .limit_en_i  (1'b0),
      .limit_i     ('0),
      .req_valid_o (rd_req_valid_o[ResIdx]),
      .req_ready_i (rd_req_ready_i[ResIdx]),
      .req_held_i  (rd_req_held_i[ResIdx]),
      .req_o       (rd_req_o[ResIdx]),
      .land_valid_i(land_valid_i[ResIdx]),
      .land_data_i (land_data_i),
      .beat_valid_o(res_beat_valid),
      .beat_ready_i(res_beat_ready),
      .beat_o      (res_beat),
      .idle_o      (res_idle)
  );

  uv_fifo #(
      .Width($bits(uv_tb_unpack_cmd_t)),
      .Depth(2)
  ) u_res_unpack_cmds (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (res_push),
      .in_ready_o (res_unpack_ready),
      .in_data_i  (res_unpack_q),
      .out_valid_o(res_unpack_valid),
      .out_ready_i(res_unpack_take),
      .out_data_o (res_unpack_head),
      .count_o    (res_unpack_count)
  );

  uv_traceback_unpack #(
      .Build(Build)
  ) u_res_unpack (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .cmd_valid_i (res_unpack_valid),
      .cmd_ready_o (res_unpack_take),
      .cmd_i       (res_unpack_head),
      .beat_valid_i(res_beat_valid),
      .beat_ready_o(res_beat_ready),
      .beat_i      (res_beat),
      .code_valid_o(res_code_valid_o),
      .code_ready_i(res_code_ready_i),
      .code_o      (res_code_o)
  );

  // Strip counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      query_strip_q <= '0;
      res_strip_q   <= '0;
    end else if (start_i) begin
      query_strip_q <= start_strip_i;
      res_strip_q   <= start_strip_i;
    end else begin
      if (query_push) begin
        query_strip_q <= query_strip_q + 1'b1;
      end
      if (res_push) begin
        res_strip_q <= res_strip_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      query_settle_q <= '0;
      res_settle_q   <= '0;
    end else begin
      query_settle_q <= (start_i || query_push) ? 2'b00 : {query_settle_q[0], 1'b1};
      res_settle_q   <= (start_i || res_push) ? 2'b00 : {res_settle_q[0], 1'b1};
    end
  end

  assign idle_o = query_idle && res_idle;

  logic unused;
  assign unused = ^{query_geo_q, res_geo_q, query_unpack_count, res_unpack_count};

  `UV_ASSERT(QueryStripInPass, working_i && query_settle_q[1] |-> (query_strip_q <= strips_i))
  `UV_ASSERT(QueryCmdFits, query_push |-> $past(query_fits))
  `UV_ASSERT(ResidueCmdFits, res_push |-> $past(res_fits))
  `UV_ASSERT(ResidueStripInPass, working_i && res_settle_q[1] |-> (res_strip_q <= strips_i))

endmodule
