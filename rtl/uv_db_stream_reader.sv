// Residue reader of one database stream.
// Sequence lengths wait in a small queue that the request side walks ahead of
// the output side, so several bursts (possibly of several sequences) are in
// flight. The rest of the newest sequence info waits beside the queue until the
// boundary has taken it and the request side has started on it. Beats are
// unpacked one residue per cycle. A reverse-strand reader walks each sequence
// from its last beat down in bursts that the DMA hands over highest beat
// first, and unpacks every beat from its top residue down, complementing the
// codes.
`include "uv_assert.svh"

module uv_db_stream_reader
  import uv_pkg::*;
#(
    parameter uv_build_e Build = BUILD_PROTEIN
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  start_i,
    input logic                  stop_i,
    input logic                  halt_i,
    input logic                  reverse_i,
    input logic [AlphaSizeW-1:0] alpha_size_i,

    // Sequence infos from the pairing stage
    input  logic         info_valid_i,
    output logic         info_ready_o,
    input  uv_seq_info_t info_i,
    input  logic         list_done_i,

    // Residue read client
    output logic          req_valid_o,
    input  logic          req_ready_i,
    output uv_dma_req_t   req_o,
    output logic          req_down_o,
    input  logic          data_valid_i,
    output logic          data_ready_o,
    input  uv_dma_rdata_t data_i,

    // Boundary
    output logic         seq_valid_o,
    input  logic         seq_ready_i,
    output uv_seq_info_t seq_o,
    output logic         res_valid_o,
    input  logic         res_ready_i,
    output uv_res_t      res_o,
    output logic         stream_end_o,

    output logic bus_err_o,
    output logic res_err_o,
    output logic idle_o
);

  localparam bit Nucleotide = (Build == BUILD_NUCLEOTIDE);
  localparam int unsigned BeatAddrW = AddrW - BeatOffW;
  localparam int unsigned PageBeatW = $clog2(PageBytes / BeatBytes);
  localparam int unsigned PageW = BeatAddrW - PageBeatW;
  localparam int unsigned HalfW = BeatAddrW / 2;
  localparam int unsigned ResPerBeatW = Nucleotide ? 5 : 4;
  localparam int unsigned ResPerBeat = 1 << ResPerBeatW;
  localparam int unsigned ResBits = DataW >> ResPerBeatW;
  localparam int unsigned CodeW = Nucleotide ? NucResW : ResW + 1;
  localparam int unsigned SeqBeatW = SeqLenW - ResPerBeatW + 1;
  localparam int unsigned SizeW = BurstLenW + 1;
  localparam int unsigned InfoDepth = 4;
  localparam int unsigned InfoIdxW = $clog2(InfoDepth);
  localparam int unsigned PtrW = InfoIdxW + 1;
  localparam int unsigned MaxBursts = 6;
  localparam int unsigned MaxBeats = 32;
  localparam int unsigned BurstCntW = $clog2(MaxBursts + 1);
  localparam int unsigned BeatCntW = $clog2(MaxBeats + 1);

  typedef enum logic [1:0] {
    REQ_IDLE,
    REQ_ADDR,
    REQ_ISSUE
  } req_state_e;

  logic                                   run_q;
  logic                                   reverse_q;

  // Info queue with a request pointer between the output and write pointers
  logic       [   SeqLenW-1:0]            len_q         [InfoDepth];
  logic       [      PtrW-1:0]            wr_ptr_q;
  logic       [      PtrW-1:0]            req_ptr_q;
  logic       [      PtrW-1:0]            out_ptr_q;
  logic       [      PtrW-1:0]            out_next;
  logic       [      PtrW-1:0]            newest;
  logic                                   push;
  logic                                   seq_take;
  logic       [   SeqLenW-1:0]            req_len;
  logic       [   SeqLenW-1:0]            out_len;
  logic       [   SeqLenW-1:0]            seq_len;
  logic                                   beat_free;

  // Rest of the newest info, until the boundary takes it
  logic                                   seq_pending_q;
  logic                                   info_clk;
  logic       [  DbIndexW-1:0]            seq_index_q;
  logic       [ BeatAddrW-1:0]            seq_beat_q;
  logic       [ BeatAddrW-1:0]            seq_spill_q;

  // Request side
  req_state_e                             req_state_q;
  logic       [  SeqBeatW-1:0]            seq_beats;
  logic       [ BeatAddrW-1:0]            cur_q;
  logic       [  SeqBeatW-1:0]            left_q;
  logic                                   req_valid_q;
  logic       [ BurstCntW-1:0]            bursts_q;
  logic       [  BeatCntW-1:0]            beats_q;
  logic       [     SizeW-1:0]            size;
  logic       [ BeatAddrW-1:0]            cur_next;
  logic       [ PageBeatW-1:0]            req_beat;
  logic                                   issue;
  logic                                   walk_load;
  logic                                   walk_clk;
  logic                                   accept;
  logic                                   data_take;

  // Residue store
  logic       [ResPerBeat-1:0][CodeW-1:0] beat_codes;
  logic       [ResPerBeat-1:0][CodeW-1:0] store_q;
  logic                                   store_clk;
  logic                                   store_take;

  // Unpacker
  typedef struct packed {
    logic                   drain;
    logic                   busy;
    logic                   first;
    logic [PtrW-1:0]        out_ptr;
    logic [SeqLenW-1:0]     remain;
    logic [ResPerBeatW-1:0] index;
  } unpack_next_t;

  unpack_next_t [            1:0] unpack_next;
  unpack_next_t                   next;
  logic                           drain_q;
  logic         [ResPerBeatW-1:0] index_q;
  logic         [    SeqLenW-1:0] remain_q;
  logic                           first_q;
  logic                           seq_busy_q;
  logic                           end_q;
  logic                           res_take;
  logic                           seq_last;
  logic                           beat_end;
  logic         [    SeqLenW-1:0] next_len;
  logic         [      CodeW-1:0] raw;
  logic                           invalid;

  // Pass state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else if (stop_i) begin
      run_q <= 1'b0;
    end else if (start_i) begin
      run_q <= 1'b1;
    end
  end

  // The strand is fixed for a pass. A copy taken at the pass start keeps the
  // job configuration off the request address, which reaches the DMA in the
  // same cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reverse_q <= 1'b0;
    end else if (start_i) begin
      reverse_q <= reverse_i;
    end
  end

  // Info queue. A new info waits until the boundary has taken the last one and
  // the request side has copied its address, so only the newest sequence needs
  // its index and addresses held. The request side starts a sequence within a
  // few cycles of ending the last one, so this costs no lookahead.
  assign beat_free = (req_ptr_q == wr_ptr_q) || ((req_ptr_q == newest) && (req_state_q == REQ_ISSUE));
  assign info_ready_o = run_q && !seq_pending_q && beat_free &&
      ((wr_ptr_q - out_ptr_q) != PtrW'(InfoDepth));
  assign push = info_valid_i && info_ready_o;
  assign out_next = out_ptr_q + 1'b1;
  assign newest = wr_ptr_q - 1'b1;
  assign req_len = len_q[req_ptr_q[InfoIdxW-1:0]];
  assign out_len = len_q[out_ptr_q[InfoIdxW-1:0]];
  assign seq_len = len_q[newest[InfoIdxW-1:0]];

  // Queue entries and the newest info load through clock gates
  for (genvar k = 0; k < InfoDepth; k++) begin : gen_len
    logic               load;
    logic               len_clk;
    logic [SeqLenW-1:0] entry_q;

    assign load = push && (wr_ptr_q[InfoIdxW-1:0] == InfoIdxW'(k));

    uv_clock_gate u_len_gate (
        .clk_i    (clk_i),
        .en_i     (load),
        .test_en_i(1'b0),
        .clk_o    (len_clk)
    );

    always_ff @(posedge len_clk) begin
      entry_q <= info_i.seq_len;
    end

    assign len_q[k] = entry_q;
  end

  uv_clock_gate u_info_gate (
      .clk_i    (clk_i),
      .en_i     (push),
      .test_en_i(1'b0),
      .clk_o    (info_clk)
  );

  always_ff @(posedge info_clk) begin
    seq_index_q <= info_i.db_index;
    seq_beat_q  <= info_i.seq_addr[AddrW-1:BeatOffW];
    seq_spill_q <= info_i.spill_addr[AddrW-1:BeatOffW];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
    end else if (stop_i || start_i) begin
      wr_ptr_q <= '0;
    end else if (push) begin
      wr_ptr_q <= wr_ptr_q + 1'b1;
    end
  end

  // The boundary takes each sequence info ahead of its residues, so that it
  // can fetch the sequence's spill region before the first residue arrives.
  // The entry stays queued until the sequence's last residue has left.
  assign seq_take = seq_valid_o && seq_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_pending_q <= 1'b0;
    end else if (stop_i || start_i) begin
      seq_pending_q <= 1'b0;
    end else if (push) begin
      seq_pending_q <= 1'b1;
    end else if (seq_take) begin
      seq_pending_q <= 1'b0;
    end
  end

  // Burst sizes and addresses. A forward walk position is the burst's first
  // beat and a reverse one its top beat, so a reverse burst starts size - 1
  // beats below the position and ends at the page start at the latest.
  always_comb begin
    logic [PageBeatW:0] room;
    if (reverse_q) begin
      room = {1'b0, cur_q[PageBeatW-1:0]} + 1'b1;
    end else begin
      room = (PageBeatW + 1)'(1 << PageBeatW) - {1'b0, cur_q[PageBeatW-1:0]};
    end
    size = SizeW'(BurstMax);
    if (left_q < SeqBeatW'(size)) begin
      size = left_q[SizeW-1:0];
    end
    if (room < (PageBeatW + 1)'(size)) begin
      size = room[SizeW-1:0];
    end
  end

  assign req_beat = reverse_q ? cur_q[PageBeatW-1:0] - PageBeatW'(size - 1'b1) :
      cur_q[PageBeatW-1:0];

  always_comb begin
    logic [PageBeatW:0] page_beat;
    logic [  PageW-1:0] page;
    page = cur_q[BeatAddrW-1:PageBeatW];
    if (reverse_q) begin
      page_beat = {1'b0, cur_q[PageBeatW-1:0]} - (PageBeatW + 1)'(size);
      if (page_beat[PageBeatW]) begin
        page = page - 1'b1;
      end
    end else begin
      page_beat = {1'b0, cur_q[PageBeatW-1:0]} + (PageBeatW + 1)'(size);
      if (page_beat[PageBeatW]) begin
        page = page + 1'b1;
      end
    end
    cur_next = {page, page_beat[PageBeatW-1:0]};
  end

  // The request is offered from the walk position itself, which moves on only
  // when the DMA takes it, so no separate request register is needed.
  assign issue = (req_state_q == REQ_ISSUE) && run_q && !halt_i && !stop_i && !req_valid_q &&
      (bursts_q != BurstCntW'(MaxBursts)) &&
      ((BeatCntW + 1)'(beats_q) + (BeatCntW + 1)'(size) <= (BeatCntW + 1)'(MaxBeats));
  assign accept = req_valid_q && req_ready_i;

  // Request walk, one sequence at a time but ahead of the output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_state_q <= REQ_IDLE;
      req_ptr_q   <= '0;
    end else if (stop_i || start_i) begin
      req_state_q <= REQ_IDLE;
      req_ptr_q   <= '0;
    end else begin
      unique case (req_state_q)
        REQ_IDLE: begin
          if (run_q && !halt_i && (req_ptr_q != wr_ptr_q)) begin
            req_state_q <= REQ_ADDR;
          end
        end
        REQ_ADDR: req_state_q <= REQ_ISSUE;
        REQ_ISSUE: begin
          if (accept && (left_q == SeqBeatW'(size))) begin
            req_state_q <= REQ_IDLE;
            req_ptr_q   <= req_ptr_q + 1'b1;
          end
        end
        default:  req_state_q <= REQ_IDLE;
      endcase
    end
  end

  // A forward walk starts at the first residue beat, a reverse one at the last
  assign seq_beats = SeqBeatW'(((SeqLenW + 1)'(req_len) +
      (SeqLenW + 1)'((1 << ResPerBeatW) - 1)) >> ResPerBeatW);

  assign walk_load = (req_state_q == REQ_ADDR) || accept;

  uv_clock_gate u_walk_gate (
      .clk_i    (clk_i),
      .en_i     (walk_load),
      .test_en_i(1'b0),
      .clk_o    (walk_clk)
  );

  always_ff @(posedge walk_clk) begin
    if (req_state_q == REQ_ADDR) begin
      logic [HalfW:0] low;
      logic [BeatAddrW-HalfW-1:0] high;
      low  = {1'b0, seq_beat_q[HalfW-1:0]} + (HalfW + 1)'(reverse_q ? seq_beats : SeqBeatW'(1));
      high = seq_beat_q[BeatAddrW-1:HalfW];
      if (low[HalfW]) begin
        high = high + 1'b1;
      end
      cur_q  <= {high, low[HalfW-1:0]};
      left_q <= seq_beats;
    end else begin
      cur_q  <= cur_next;
      left_q <= left_q - SeqBeatW'(size);
    end
  end

  // Request valid and outstanding counts. A request offered before a stop is
  // still taken and counted, because the DMA has seen it.
  assign data_take = data_valid_i && data_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      bursts_q <= '0;
      beats_q <= '0;
    end else begin
      if (issue) begin
        req_valid_q <= 1'b1;
      end else if (req_ready_i) begin
        req_valid_q <= 1'b0;
      end
      bursts_q <= bursts_q + BurstCntW'(accept) - BurstCntW'(data_take && data_i.last);
      beats_q  <= beats_q + (accept ? BeatCntW'(size) : '0) - BeatCntW'(data_take);
    end
  end

  assign req_valid_o = req_valid_q;
  assign req_o = '{
          addr: {cur_q[BeatAddrW-1:PageBeatW], req_beat, BeatOffW'(0)},
          len: BurstLenW'(size - 1'b1)
      };
  assign req_down_o = reverse_q;

  // Residue store. Each residue is kept as its code and one flag for a value
  // past the alphabet, which is all the output stage looks at, so the store is
  // narrower than a beat. A beat loads only once the last one is used up, so the
  // ready stays a register. The stream is taken at most every other cycle,
  // which hides the cycle this costs at a beat change.
  for (genvar r = 0; r < ResPerBeat; r++) begin : gen_compact
    logic [ResBits-1:0] value;
    assign value = data_i.data[r*ResBits+:ResBits];
    if (Nucleotide) begin : gen_nuc
      assign beat_codes[r] = value[ResBits-1] ? '1 : value[CodeW-1:0];
    end else begin : gen_prot
      assign beat_codes[r] = {|value[ResBits-1:ResW], value[ResW-1:0]};
    end
  end

  assign data_ready_o = !run_q || !drain_q;
  assign store_take   = run_q && data_valid_i && !drain_q;

  uv_clock_gate u_store_gate (
      .clk_i    (clk_i),
      .en_i     (store_take),
      .test_en_i(1'b0),
      .clk_o    (store_clk)
  );

  always_ff @(posedge store_clk) begin
    store_q <= beat_codes;
  end

  // Unpacker, with both outcomes of the late residue ready worked out
  assign res_take = res_valid_o && res_ready_i;
  assign seq_last = (remain_q == SeqLenW'(1));
  assign beat_end = reverse_q ? (index_q == '0) : (index_q == '1);
  assign next_len = len_q[out_next[InfoIdxW-1:0]];

  // A reverse walk starts at the top residue of the sequence's last beat
  function automatic logic [ResPerBeatW-1:0] first_index(logic [SeqLenW-1:0] len, logic backward);
    return backward ? ResPerBeatW'(len - 1'b1) : '0;
  endfunction

  for (genvar t = 0; t < 2; t++) begin : gen_unpack_next
    logic take;

    assign take = res_valid_o && (t == 1);

    always_comb begin
      unpack_next[t] = '{
          drain: drain_q || store_take,
          busy: seq_busy_q,
          first: first_q,
          out_ptr: out_ptr_q,
          remain: remain_q,
          index: index_q
      };
      if (take) begin
        unpack_next[t].first  = 1'b0;
        unpack_next[t].remain = remain_q - 1'b1;
        unpack_next[t].index  = reverse_q ? index_q - 1'b1 : index_q + 1'b1;
        if (seq_last || beat_end) begin
          unpack_next[t].drain = 1'b0;
        end
        if (seq_last) begin
          // The next queued sequence opens at once, its first beat is still to come
          unpack_next[t].out_ptr = out_next;
          unpack_next[t].busy    = (out_next != wr_ptr_q);
          unpack_next[t].first   = 1'b1;
          unpack_next[t].remain  = next_len;
          unpack_next[t].index   = first_index(next_len, reverse_q);
        end
      end else if (!seq_busy_q && run_q && (out_ptr_q != wr_ptr_q)) begin
        unpack_next[t].busy   = 1'b1;
        unpack_next[t].first  = 1'b1;
        unpack_next[t].remain = out_len;
        unpack_next[t].index  = first_index(out_len, reverse_q);
      end
    end
  end

  assign next = unpack_next[res_ready_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q <= 1'b0;
      seq_busy_q <= 1'b0;
      first_q <= 1'b0;
      out_ptr_q <= '0;
    end else if (stop_i || start_i) begin
      drain_q <= 1'b0;
      seq_busy_q <= 1'b0;
      first_q <= 1'b0;
      out_ptr_q <= '0;
    end else begin
      drain_q <= next.drain;
      seq_busy_q <= next.busy;
      first_q <= next.first;
      out_ptr_q <= next.out_ptr;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remain_q <= '0;
      index_q  <= '0;
    end else begin
      remain_q <= next.remain;
      index_q  <= next.index;
    end
  end

  assign res_valid_o = seq_busy_q && drain_q;
  assign raw = store_q[index_q];

  if (Nucleotide) begin : gen_nuc_code
    logic [NucResW-1:0]    nuc_code;
    logic [AlphaSizeW-1:0] unused_alpha_size;
    assign unused_alpha_size = alpha_size_i;

    // Complement: A and T, C and G swap, N stays. An invalid value goes out as
    // N, because the array must never see codes 5 to 7 and the job stops anyway.
    always_comb begin
      nuc_code = raw[NucResW-1:0];
      if (reverse_q && !raw[NucResW-1]) begin
        nuc_code = {1'b0, ~raw[NucResW-2:0]};
      end
      if (invalid) begin
        nuc_code = NucN;
      end
    end

    assign invalid = (raw > NucN);
    assign res_o.code = ResW'(nuc_code);

    `UV_ASSERT(CodeValid, res_valid_o |-> (res_o.code <= ResW'(NucN)))
  end else begin : gen_prot_code
    // An invalid value goes out as code 0, the job stops on the error
    assign invalid = raw[ResW] || (AlphaSizeW'(raw[ResW-1:0]) >= alpha_size_i);
    assign res_o.code = invalid ? '0 : raw[ResW-1:0];

    `UV_ASSERT(CodeValid, res_valid_o |-> ({1'b0, res_o.code} < alpha_size_i))
  end

  assign res_o.first = first_q;
  assign res_o.last = seq_last;

  assign seq_valid_o = run_q && seq_pending_q;
  assign seq_o = '{
          db_index: seq_index_q,
          strand: reverse_q ? STRAND_REV : STRAND_FWD,
          seq_len: seq_len,
          seq_addr: {seq_beat_q, BeatOffW'(0)},
          spill_addr: {seq_spill_q, BeatOffW'(0)}
      };

  // Stream end once the list is done and every queued sequence has left
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_q <= 1'b0;
    end else if (stop_i || start_i) begin
      end_q <= 1'b0;
    end else if (run_q && list_done_i && (out_ptr_q == wr_ptr_q) && !seq_busy_q) begin
      end_q <= 1'b1;
    end
  end

  assign stream_end_o = end_q;

  // The strand follows from the reader, and addresses are whole beats
  logic unused_info;
  assign unused_info = ^{info_i.strand, info_i.seq_addr[BeatOffW-1:0],
                         info_i.spill_addr[BeatOffW-1:0]};
  assign bus_err_o = store_take && data_i.err;
  assign res_err_o = res_valid_o && invalid;
  assign idle_o = (bursts_q == '0) && !req_valid_q;

`ifndef SYNTHESIS
  // Residues taken of the current sequence, and whether one is open
  logic [SeqLenW-1:0] taken_q;
  logic               in_seq_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q  <= '0;
      in_seq_q <= 1'b0;
    end else if (stop_i || start_i) begin
      taken_q  <= '0;
      in_seq_q <= 1'b0;
    end else if (res_take) begin
      taken_q  <= res_o.last ? '0 : taken_q + 1'b1;
      in_seq_q <= !res_o.last;
    end
  end

  // Burst sizes in flight, and the byte address where the next burst of the
  // sequence must start (forward) or end (reverse), in full-width arithmetic
  int unsigned             sizes_q         [$];
  int unsigned             beat_in_burst_q;
  logic                    follow_q;
  logic        [AddrW-1:0] expect_q;
  logic        [AddrW-1:0] burst_edge;

  assign burst_edge = reverse_q ? req_o.addr + (AddrW'(req_o.len) << BeatOffW) : req_o.addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sizes_q.delete();
      beat_in_burst_q <= 0;
      follow_q <= 1'b0;
    end else begin
      if (accept) begin
        sizes_q.push_back(int'(size));
        follow_q <= (left_q != SeqBeatW'(size));
        expect_q <= reverse_q ? req_o.addr - AddrW'(BeatBytes) :
            req_o.addr + (AddrW'(size) << BeatOffW);
      end
      if (stop_i || start_i) begin
        follow_q <= 1'b0;
      end
      if (data_take) begin
        `UV_ASSERT_I(LastAtBurstEnd, data_i.last == (beat_in_burst_q + 1 == sizes_q[0]))
        if (beat_in_burst_q + 1 == sizes_q[0]) begin
          void'(sizes_q.pop_front());
          beat_in_burst_q <= 0;
        end else begin
          beat_in_burst_q <= beat_in_burst_q + 1;
        end
      end
    end
  end

  `UV_ASSERT(BurstsAdjoin, accept && follow_q && !start_i |-> (burst_edge == expect_q))
  `UV_ASSERT(ReqDirection, req_valid_o |-> (req_down_o == reverse_q))
  `UV_ASSERT(StrandSteady, req_valid_o || res_valid_o |-> (reverse_q == reverse_i))
  `UV_ASSERT(FirstAlternates, res_valid_o |-> (res_o.first == !in_seq_q))
  `UV_ASSERT(LastAtLength, res_valid_o |-> (res_o.last == (taken_q + 1'b1 == out_len)))
  `UV_ASSERT(EndAfterLast, stream_end_o |-> !in_seq_q && !res_valid_o)
`endif

  // Boundary handshakes, where a job stop may drop valid
  `UV_ASSERT_HANDSHAKE_STOP(ResHandshake, res_valid_o, res_ready_i, res_o, stop_i)
  `UV_ASSERT_HANDSHAKE_STOP(SeqHandshake, seq_valid_o, seq_ready_i, seq_o, stop_i || start_i)
  `UV_ASSERT(FirstAfterSeq, res_take && res_o.first |-> !(seq_pending_q && (out_ptr_q == newest)))
  `UV_ASSERT(ResHasSeq, res_valid_o |-> (out_ptr_q != wr_ptr_q))
  `UV_ASSERT(SeqInQueue, seq_pending_q |-> (out_ptr_q != wr_ptr_q))

  // DMA client
  `UV_ASSERT_HANDSHAKE(ReqHandshake, req_valid_o, req_ready_i, req_o)
  `UV_ASSERT(
      ReqNoPageCross,
      req_valid_o |-> ({1'b0, req_o.addr[PageBeatW+BeatOffW-1:BeatOffW]} + (PageBeatW + 1)'(req_o.len)) < (PageBeatW + 1)'(1 << PageBeatW))
  `UV_ASSERT(DataExpected, data_valid_i |-> (bursts_q != '0) && (beats_q != '0))
  `UV_ASSERT(BeatsInRange, beats_q <= BeatCntW'(MaxBeats))
  `UV_ASSERT(BurstsInRange, bursts_q <= BurstCntW'(MaxBursts))
  `UV_ASSERT(StartDrained, start_i |-> (bursts_q == '0) && !req_valid_q)

  // Queue and store
  `UV_ASSERT(QueueInRange, (wr_ptr_q - out_ptr_q) <= PtrW'(InfoDepth))
  `UV_ASSERT(RequestInQueue, (req_ptr_q - out_ptr_q) <= (wr_ptr_q - out_ptr_q))
  `UV_ASSERT(RequestNewest, (req_state_q == REQ_ADDR) |-> (req_ptr_q == newest))
  `UV_ASSERT_KNOWN(DataReadyKnown, data_ready_o)
  `UV_ASSERT_KNOWN(ReqValidKnown, req_valid_o)

endmodule
