// Segment list walker and header parser of the database streamer.
// We read the segment list and then every segment front to back through the
// header client, several bursts ahead, pick out the header beat of each record
// and skip its residue beats. When a header shows that the next record starts
// beyond what was already requested, the request side jumps there, so a long
// sequence is read only once.
`include "uv_assert.svh"

module uv_db_stream_walk
  import uv_pkg::*;
#(
    parameter uv_build_e Build = BUILD_PROTEIN,
    localparam int unsigned BeatAddrW = AddrW - BeatOffW
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [BeatAddrW-1:0] seg_beat_i,
    input logic [SegCountW-1:0] seg_count_i,
    input logic                 start_i,
    input logic                 stop_i,
    input logic                 halt_i,

    // Header read client
    output logic          hd_req_valid_o,
    input  logic          hd_req_ready_i,
    output uv_dma_req_t   hd_req_o,
    input  logic          hd_data_valid_i,
    output logic          hd_data_ready_o,
    input  uv_dma_rdata_t hd_data_i,

    // Sequence records in database order
    output logic                 rec_valid_o,
    input  logic                 rec_ready_i,
    output logic [  SeqLenW-1:0] rec_len_o,
    output logic [BeatAddrW-1:0] rec_beat_o,
    output logic                 done_o,

    output logic    err_valid_o,
    output uv_err_e err_code_o,
    output logic    idle_o
);

  localparam bit Nucleotide = (Build == BUILD_NUCLEOTIDE);
  localparam int unsigned ResPerBeatW = Nucleotide ? 5 : 4;
  localparam int unsigned PageBeatW = $clog2(PageBytes / BeatBytes);
  localparam int unsigned PageW = BeatAddrW - PageBeatW;
  localparam int unsigned SegBeatW = 32 - BeatOffW;
  localparam int unsigned RecBeatW = SeqLenW - ResPerBeatW + 1;
  localparam int unsigned SizeW = BurstLenW + 1;
  localparam int unsigned HdBursts = 4;
  localparam int unsigned SegDepth = 2;
  localparam int unsigned SegCntW = $clog2(SegDepth + 1);
  localparam int unsigned TagCntW = $clog2(HdBursts + 1);
  localparam int unsigned SerialW = 2;
  localparam int unsigned HalfW = BeatAddrW / 2;

  typedef enum logic {
    TAG_LIST = 1'b0,
    TAG_DATA = 1'b1
  } tag_kind_e;

  // One issued burst, in request order. A data burst either continues from the
  // last data beat of its segment or, after a jump, starts at the next record.
  typedef struct packed {
    tag_kind_e          kind;
    logic [SerialW-1:0] serial;
    logic               jump;
  } tag_t;

  typedef struct packed {
    logic [BeatAddrW-1:0] base;
    logic [SegBeatW-1:0]  beats;
  } seg_t;

  // The fields of a beat that a list entry or a header can use
  typedef struct packed {
    logic             err;
    logic             last;
    logic [31:0]      bytes;
    logic [AddrW-1:0] addr;
  } beat_t;

  // Beats of the next burst, up to the cap, the page end and the count left
  function automatic logic [SizeW-1:0] burst_size(logic [PageBeatW-1:0] page_beat,
                                                  logic [SegBeatW-1:0] left, logic [SizeW-1:0] cap);
    logic [PageBeatW:0] to_page;
    logic [  SizeW-1:0] size;
    to_page = (PageBeatW + 1)'(1 << PageBeatW) - {1'b0, page_beat};
    size = cap;
    if (left < SegBeatW'(cap)) begin
      size = left[SizeW-1:0];
    end
    if (to_page < (PageBeatW + 1)'(size)) begin
      size = to_page[SizeW-1:0];
    end
    return size;
  endfunction

  // Beat address after a burst that stays inside its page
  function automatic logic [BeatAddrW-1:0] step_beat(logic [BeatAddrW-1:0] addr,
                                                     logic [SizeW-1:0] size);
    logic [PageBeatW:0] page_beat;
    logic [  PageW-1:0] page;
    page_beat = {1'b0, addr[PageBeatW-1:0]} + (PageBeatW + 1)'(size);
    page = addr[BeatAddrW-1:PageBeatW];
    if (page_beat[PageBeatW]) begin
      page = page + 1'b1;
    end
    return {page, page_beat[PageBeatW-1:0]};
  endfunction

  // Beat address plus a record's beats, the upper part only incremented
  function automatic logic [BeatAddrW-1:0] add_beats(logic [BeatAddrW-1:0] addr,
                                                     logic [RecBeatW-1:0] beats);
    logic [HalfW:0] low;
    logic [BeatAddrW-HalfW-1:0] high;
    low  = {1'b0, addr[HalfW-1:0]} + (HalfW + 1)'(beats);
    high = addr[BeatAddrW-1:HalfW];
    if (low[HalfW]) begin
      high = high + 1'b1;
    end
    return {high, low[HalfW-1:0]};
  endfunction

  // Pass state
  logic                        live_q;
  logic                        done_q;

  // Segment list requests
  logic        [SegCountW-1:0] list_left_q;
  logic        [BeatAddrW-1:0] list_addr_q;
  logic        [  SegCntW-1:0] list_pending_q;
  logic        [  SegCntW-1:0] seg_count;
  logic        [  SegCntW-1:0] list_credit;

  // Segment data requests
  logic                        seg_active_q;
  logic        [BeatAddrW-1:0] req_addr_q;
  logic        [ SegBeatW-1:0] req_left_q;
  logic        [  SerialW-1:0] req_serial_q;
  logic                        jumped_q;

  // Request register
  logic                        hd_req_valid_q;
  uv_dma_req_t                 hd_req_q;
  logic                        req_free;
  logic                        can_issue;
  logic                        jump;
  logic                        list_go;
  logic                        data_go;
  logic                        seg_take;
  logic        [    SizeW-1:0] list_size;
  logic        [    SizeW-1:0] data_size;
  logic                        req_clk;
  logic                        position_load;
  logic                        position_clk;

  // Parser
  logic        [  SerialW-1:0] parse_serial_q;
  logic        [BeatAddrW-1:0] parse_next_q;
  logic        [ SegBeatW-1:0] parse_left_q;
  logic                        beat_first_q;
  logic        [ RecBeatW-1:0] gap_q;
  logic                        gap_load;
  logic                        gap_clk;
  logic                        hdr_busy_q;
  logic        [  SeqLenW-1:0] hdr_len_q;
  logic        [ RecBeatW-1:0] hdr_beats_q;
  logic                        hdr_bad;

  logic                        rec_valid_q;
  logic        [BeatAddrW-1:0] rec_beat_q;
  logic                        header_take;
  logic                        next_load;
  logic                        header_clk;
  logic                        next_clk;
  logic                        record_clk;

  // FIFOs
  logic                        beat_take;
  beat_t                       beat;
  tag_t                        tag_in;
  tag_t                        tag;
  logic                        tag_push;
  logic                        tag_ready;
  logic                        tag_valid;
  logic                        tag_pop;
  logic        [  TagCntW-1:0] tag_count;
  seg_t                        seg_in;
  seg_t                        seg_head;
  logic                        seg_push;
  logic                        seg_valid;
  logic                        seg_ready;
  seg_t                        parse_head;
  logic                        parse_ready;
  logic                        parse_valid;
  logic        [          1:0] parse_count;
  logic                        seg_flush;

  // Beat decode
  logic                        is_list;
  logic                        switch_seg;
  logic                        is_header;
  logic                        list_bad;
  logic                        bus_err;

  assign seg_flush = start_i || stop_i;

  // Beats are used straight from the DMA's output register. Its ready depends
  // on walker registers only, never on the beat itself.
  assign beat = '{
          err: hd_data_i.err,
          last: hd_data_i.last,
          bytes: hd_data_i.data[95:64],
          addr: hd_data_i.data[AddrW-1:0]
      };
  assign hd_data_ready_o = beat_take;

  // Issued bursts, popped on their last beat. Never flushed, so a stop
  // still drains every beat that was asked for.
  uv_fifo #(
      .Width($bits(tag_t)),
      .Depth(HdBursts)
  ) u_tag_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (tag_push),
      .in_ready_o (tag_ready),
      .in_data_i  (tag_in),
      .out_valid_o(tag_valid),
      .out_ready_i(tag_pop),
      .out_data_o (tag),
      .count_o    (tag_count)
  );

  // Parsed segment entries waiting for the request side. Both segment FIFOs
  // drain themselves when the walk stops rather than being flushed, so their
  // valid never drops without a pop.
  uv_fifo #(
      .Width     ($bits(seg_t)),
      .Depth     (SegDepth),
      .GatedLoads(1'b1)
  ) u_seg_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (seg_push),
      .in_ready_o (seg_ready),
      .in_data_i  (seg_in),
      .out_valid_o(seg_valid),
      .out_ready_i(seg_take || !live_q),
      .out_data_o (seg_head),
      .count_o    (seg_count)
  );

  // Segments being requested, waiting for the parser to reach them
  uv_fifo #(
      .Width     ($bits(seg_t)),
      .Depth     (2),
      .GatedLoads(1'b1)
  ) u_parse_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (seg_take),
      .in_ready_o (parse_ready),
      .in_data_i  (seg_head),
      .out_valid_o(parse_valid),
      .out_ready_i((beat_take && switch_seg) || !live_q),
      .out_data_o (parse_head),
      .count_o    (parse_count)
  );

  // Request side
  assign req_free = !hd_req_valid_q || hd_req_ready_i;
  assign can_issue = live_q && !halt_i && !stop_i && req_free && tag_ready;
  assign list_credit = SegCntW'(SegDepth) - seg_count - list_pending_q;

  // Jump past residue beats once the parser knows where the next record starts.
  // Both sides count down to the same segment end, so the parser is ahead when
  // it has fewer beats left.
  assign jump = live_q && seg_active_q && req_free && (parse_serial_q == req_serial_q) &&
      (parse_left_q < req_left_q);

  always_comb begin
    list_size = burst_size(list_addr_q[PageBeatW-1:0], SegBeatW'(list_left_q), SizeW'(list_credit));
    data_size = burst_size(req_addr_q[PageBeatW-1:0], req_left_q, SizeW'(BurstMax));
  end

  assign list_go  = can_issue && !jump && (list_left_q != '0) && (list_credit != '0);
  assign data_go  = can_issue && !jump && !list_go && seg_active_q;
  assign seg_take = live_q && !halt_i && !stop_i && !seg_active_q && seg_valid && parse_ready;

  assign tag_push = list_go || data_go;
  assign tag_in   = '{kind: list_go ? TAG_LIST : TAG_DATA, serial: req_serial_q, jump: jumped_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hd_req_valid_q <= 1'b0;
    end else if (list_go || data_go) begin
      hd_req_valid_q <= 1'b1;
    end else if (hd_req_ready_i) begin
      hd_req_valid_q <= 1'b0;
    end
  end

  // Wide registers below load through clock gates
  uv_clock_gate u_req_gate (
      .clk_i    (clk_i),
      .en_i     (tag_push),
      .test_en_i(1'b0),
      .clk_o    (req_clk)
  );

  always_ff @(posedge req_clk) begin
    if (list_go) begin
      hd_req_q.addr <= {list_addr_q, BeatOffW'(0)};
      hd_req_q.len  <= BurstLenW'(list_size - 1'b1);
    end else begin
      hd_req_q.addr <= {req_addr_q, BeatOffW'(0)};
      hd_req_q.len  <= BurstLenW'(data_size - 1'b1);
    end
  end

  assign hd_req_valid_o = hd_req_valid_q;
  assign hd_req_o = hd_req_q;

  // Segment list position
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_left_q <= '0;
      list_addr_q <= '0;
      list_pending_q <= '0;
    end else if (stop_i) begin
      list_left_q <= '0;
      list_pending_q <= '0;
    end else if (start_i) begin
      list_left_q <= seg_count_i;
      list_addr_q <= seg_beat_i;
      list_pending_q <= '0;
    end else begin
      if (list_go) begin
        list_left_q <= list_left_q - SegCountW'(list_size);
        list_addr_q <= step_beat(list_addr_q, list_size);
      end
      list_pending_q <= list_pending_q + (list_go ? SegCntW'(list_size) : '0) -
          SegCntW'(beat_take && is_list && live_q);
    end
  end

  // Segment data position
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_active_q <= 1'b0;
      req_serial_q <= '0;
      jumped_q <= 1'b0;
    end else if (seg_flush) begin
      seg_active_q <= 1'b0;
      req_serial_q <= '0;
      jumped_q <= 1'b0;
    end else if (seg_take) begin
      seg_active_q <= 1'b1;
      req_serial_q <= req_serial_q + 1'b1;
      jumped_q <= 1'b0;
    end else if (jump) begin
      seg_active_q <= (parse_left_q != '0);
      jumped_q <= 1'b1;
    end else if (data_go) begin
      seg_active_q <= (req_left_q != SegBeatW'(data_size));
      jumped_q <= 1'b0;
    end
  end

  assign position_load = seg_take || jump || data_go;

  uv_clock_gate u_position_gate (
      .clk_i    (clk_i),
      .en_i     (position_load),
      .test_en_i(1'b0),
      .clk_o    (position_clk)
  );

  always_ff @(posedge position_clk) begin
    if (seg_take) begin
      req_addr_q <= seg_head.base;
      req_left_q <= seg_head.beats;
    end else if (jump) begin
      req_addr_q <= parse_next_q;
      req_left_q <= parse_left_q;
    end else begin
      req_addr_q <= step_beat(req_addr_q, data_size);
      req_left_q <= req_left_q - SegBeatW'(data_size);
    end
  end

  // Beat decode. A segment's first beat and the first beat after a jump are
  // headers, and otherwise the gap counts the residue beats up to the next
  // one. The header at the jump target is not requested before the jump, so
  // the parser's next record is still there when the burst arrives.
  assign is_list = (tag.kind == TAG_LIST);
  assign switch_seg = !is_list && (tag.serial != parse_serial_q);
  assign is_header = live_q && !is_list &&
      (switch_seg || ((parse_left_q != '0) && ((beat_first_q && tag.jump) || (gap_q == '0))));

  // A header waits for the record register. The beat after a header waits a
  // cycle, so that it meets the updated position of the next record.
  assign beat_take = hd_data_valid_i && !hdr_busy_q && !(is_header && rec_valid_q);
  assign tag_pop = beat_take && beat.last;

  assign list_bad = (beat.addr[BeatOffW-1:0] != '0) || (beat.bytes[BeatOffW-1:0] != '0);
  assign bus_err = live_q && beat_take && beat.err;

  assign seg_push = live_q && beat_take && is_list && !beat.err && !list_bad && (beat.bytes != '0);
  assign seg_in = '{base: beat.addr[AddrW-1:BeatOffW], beats: beat.bytes[31:BeatOffW]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_first_q <= 1'b1;
    end else if (beat_take) begin
      beat_first_q <= beat.last;
    end
  end

  // Residue beats before the next header. A header never needs its own
  // count, because the cycle after it reloads the gap.
  assign gap_load = hdr_busy_q || (beat_take && !is_list && !is_header);

  uv_clock_gate u_gap_gate (
      .clk_i    (clk_i),
      .en_i     (gap_load),
      .test_en_i(1'b0),
      .clk_o    (gap_clk)
  );

  always_ff @(posedge gap_clk) begin
    if (hdr_busy_q) begin
      gap_q <= hdr_beats_q - 1'b1;
    end else begin
      gap_q <= gap_q - 1'b1;
    end
  end

  // Header length check and record
  assign hdr_bad = (hdr_len_q == '0) || (SegBeatW'(hdr_beats_q) > parse_left_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parse_serial_q <= '0;
      parse_left_q <= '0;
      hdr_busy_q <= 1'b0;
      rec_valid_q <= 1'b0;
    end else if (seg_flush) begin
      parse_serial_q <= '0;
      parse_left_q <= '0;
      hdr_busy_q <= 1'b0;
      rec_valid_q <= 1'b0;
    end else begin
      if (rec_valid_q && rec_ready_i) begin
        rec_valid_q <= 1'b0;
      end
      if (hdr_busy_q) begin
        hdr_busy_q <= 1'b0;
        if (!hdr_bad && live_q) begin
          rec_valid_q  <= 1'b1;
          parse_left_q <= parse_left_q - SegBeatW'(hdr_beats_q);
        end
      end else if (beat_take && is_header) begin
        hdr_busy_q <= 1'b1;
        if (switch_seg) begin
          parse_serial_q <= tag.serial;
          parse_left_q   <= parse_head.beats;
        end
      end
    end
  end

  // Header fields and the next record's beat address. A header is taken only
  // while the record register is empty, so the record's length is read
  // straight from the header register.
  assign header_take = beat_take && is_header;
  assign next_load   = hdr_busy_q || (header_take && switch_seg);

  uv_clock_gate u_header_gate (
      .clk_i    (clk_i),
      .en_i     (header_take),
      .test_en_i(1'b0),
      .clk_o    (header_clk)
  );

  uv_clock_gate u_next_gate (
      .clk_i    (clk_i),
      .en_i     (next_load),
      .test_en_i(1'b0),
      .clk_o    (next_clk)
  );

  uv_clock_gate u_record_gate (
      .clk_i    (clk_i),
      .en_i     (hdr_busy_q),
      .test_en_i(1'b0),
      .clk_o    (record_clk)
  );

  // Header beat plus the rounded-up residue beats
  always_ff @(posedge header_clk) begin
    hdr_len_q <= beat.addr[SeqLenW-1:0];
    hdr_beats_q <= RecBeatW'(((SeqLenW + 1)'(beat.addr[SeqLenW-1:0]) +
        (SeqLenW + 1)'((2 << ResPerBeatW) - 1)) >> ResPerBeatW);
  end

  always_ff @(posedge next_clk) begin
    if (hdr_busy_q) begin
      parse_next_q <= add_beats(parse_next_q, hdr_beats_q);
    end else begin
      parse_next_q <= parse_head.base;
    end
  end

  always_ff @(posedge record_clk) begin
    rec_beat_q <= parse_next_q;
  end

  assign rec_valid_o = rec_valid_q;
  assign rec_len_o   = hdr_len_q;
  assign rec_beat_o  = rec_beat_q;

  // Errors stop the walk at once
  always_comb begin
    err_valid_o = 1'b0;
    err_code_o  = ERR_BUS;
    if (bus_err) begin
      err_valid_o = 1'b1;
      err_code_o  = ERR_BUS;
    end else if (live_q && beat_take && is_list && list_bad) begin
      err_valid_o = 1'b1;
      err_code_o  = ERR_BAD_DESCRIPTOR;
    end else if (live_q && hdr_busy_q && hdr_bad) begin
      err_valid_o = 1'b1;
      err_code_o  = ERR_BAD_LENGTH;
    end
  end

  // Walk done once every list entry, segment and record has been handled
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
      done_q <= 1'b0;
    end else if (stop_i) begin
      live_q <= 1'b0;
      done_q <= 1'b0;
    end else if (start_i) begin
      live_q <= 1'b1;
      done_q <= 1'b0;
    end else if (err_valid_o) begin
      live_q <= 1'b0;
    end else if (live_q && (list_left_q == '0) && (list_pending_q == '0) && !seg_valid &&
                 !seg_active_q && !parse_valid && (tag_count == '0) && (parse_left_q == '0) &&
                 !hdr_busy_q && !rec_valid_q) begin
      done_q <= 1'b1;
    end
  end

  assign done_o = done_q;
  assign idle_o = (tag_count == '0);

  // Protocol checks
  `UV_ASSERT_HANDSHAKE(HdReqHandshake, hd_req_valid_o, hd_req_ready_i, hd_req_o)
  `UV_ASSERT_HANDSHAKE_STOP(RecHandshake, rec_valid_o, rec_ready_i, {rec_len_o, rec_beat_o},
                            seg_flush)
  `UV_ASSERT(BeatHasTag, hd_data_valid_i |-> tag_valid)
  `UV_ASSERT(DataHasTag, hd_data_valid_i |-> (tag_count != '0))
  `UV_ASSERT(
      ReqNoPageCross,
      hd_req_valid_o |-> ({1'b0, hd_req_o.addr[PageBeatW+BeatOffW-1:BeatOffW]} + (PageBeatW + 1)'(hd_req_o.len)) < (PageBeatW + 1)'(1 << PageBeatW))
  `UV_ASSERT(StartDrained,
             start_i |-> (tag_count == '0) && !hd_req_valid_q && !seg_valid && !parse_valid)
  `UV_ASSERT(SegHasRoom, seg_push |-> seg_ready)
  `UV_ASSERT(SerialDistance, live_q |-> (req_serial_q - parse_serial_q) == SerialW'(parse_count))
  `UV_ASSERT(SwitchHasSegment, live_q && beat_take && switch_seg |-> parse_valid)
  `UV_ASSERT(SwitchAtStart, live_q && beat_take && switch_seg |-> beat_first_q)
  `UV_ASSERT(JumpAtHeader,
             live_q && beat_take && beat_first_q && tag.jump && !is_list |-> is_header)
  `UV_ASSERT(ListPendingSane, live_q && beat_take && is_list |-> (list_pending_q != '0))
  `UV_ASSERT(DataInsideSegment, live_q && beat_take && !is_list && !is_header |-> (gap_q != '0))
  `UV_ASSERT(
      SameSegmentEnd,
      live_q && seg_active_q && (parse_serial_q == req_serial_q) |-> (req_addr_q + BeatAddrW'(req_left_q)) == (parse_next_q + BeatAddrW'(parse_left_q)))
  `UV_ASSERT_KNOWN(ReqValidKnown, hd_req_valid_o)
  `UV_ASSERT_KNOWN(DataReadyKnown, hd_data_ready_o)

endmodule
