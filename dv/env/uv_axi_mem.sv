// AXI4 subordinate memory model with random timing and injected errors
`include "uv_assert.svh"

module uv_axi_mem #(
    parameter int unsigned IdW = 4,
    parameter int unsigned AddrW = 48,
    parameter int unsigned DataW = 128,
    parameter int unsigned MaxReads = 16,
    parameter int unsigned MaxWrites = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [  IdW-1:0] axi_awid_i,
    input  logic [AddrW-1:0] axi_awaddr_i,
    input  logic [      7:0] axi_awlen_i,
    input  logic [      2:0] axi_awsize_i,
    input  logic [      1:0] axi_awburst_i,
    input  logic             axi_awlock_i,
    input  logic [      3:0] axi_awcache_i,
    input  logic [      2:0] axi_awprot_i,
    input  logic [      3:0] axi_awqos_i,
    input  logic             axi_awvalid_i,
    output logic             axi_awready_o,

    input  logic [  DataW-1:0] axi_wdata_i,
    input  logic [DataW/8-1:0] axi_wstrb_i,
    input  logic               axi_wlast_i,
    input  logic               axi_wvalid_i,
    output logic               axi_wready_o,

    output logic [IdW-1:0] axi_bid_o,
    output logic [    1:0] axi_bresp_o,
    output logic           axi_bvalid_o,
    input  logic           axi_bready_i,

    input  logic [  IdW-1:0] axi_arid_i,
    input  logic [AddrW-1:0] axi_araddr_i,
    input  logic [      7:0] axi_arlen_i,
    input  logic [      2:0] axi_arsize_i,
    input  logic [      1:0] axi_arburst_i,
    input  logic             axi_arlock_i,
    input  logic [      3:0] axi_arcache_i,
    input  logic [      2:0] axi_arprot_i,
    input  logic [      3:0] axi_arqos_i,
    input  logic             axi_arvalid_i,
    output logic             axi_arready_o,

    output logic [  IdW-1:0] axi_rid_o,
    output logic [DataW-1:0] axi_rdata_o,
    output logic [      1:0] axi_rresp_o,
    output logic             axi_rlast_o,
    output logic             axi_rvalid_o,
    input  logic             axi_rready_i
);

  localparam int unsigned StrbW = DataW / 8;

  localparam logic [1:0] RespOkay = 2'b00;

  typedef logic [AddrW-1:0] addr_t;
  typedef logic [DataW-1:0] data_t;

  typedef struct {
    logic [IdW-1:0]  id;
    addr_t           addr;
    int unsigned     len;
    int unsigned     size;
    logic [1:0]      burst;
    int unsigned     beat;
    longint unsigned due;
    logic [1:0]      resp;
    int unsigned     number;
  } burst_t;

  typedef struct {
    data_t            data;
    logic [StrbW-1:0] strb;
    logic             last;
  } wbeat_t;

  typedef struct {
    bit         write;
    addr_t      lo;
    addr_t      hi;
    logic [1:0] resp;
  } err_range_t;

  typedef struct {
    int unsigned skip;
    logic [1:0]  resp;
  } err_id_t;

  // Settings
  int unsigned           rd_lat_min = 1;
  int unsigned           rd_lat_max = 200;
  int unsigned           wr_lat_min = 1;
  int unsigned           wr_lat_max = 50;
  int unsigned           ar_stall_pct = 0;
  int unsigned           aw_stall_pct = 0;
  int unsigned           w_stall_pct = 0;
  int unsigned           r_gap_pct = 0;
  int unsigned           b_gap_pct = 0;
  bit                    reorder = 1'b1;
  bit                    interleave = 1'b1;
  bit                    own_draws = 1'b0;
  int unsigned           draw_state;

  err_range_t            err_ranges        [     $];
  logic            [1:0] rd_err_burst      [int unsigned];
  logic            [1:0] wr_err_burst      [int unsigned];
  err_id_t               rd_err_id         [int unsigned];
  err_id_t               wr_err_id         [int unsigned];
  addr_t                 nth_lo            [     $];
  addr_t                 nth_hi            [     $];
  int unsigned           nth_skip;
  logic            [1:0] nth_resp;
  bit                    nth_armed;

  // Counters, kept across reset. Burst numbers for error injection count from 0
  // with rd_bursts and wr_bursts.
  int unsigned           rd_bursts;
  int unsigned           wr_bursts;
  int unsigned           rd_beats;
  int unsigned           wr_beats;
  int unsigned           rd_err_beats;
  int unsigned           wr_err_bursts;
  int unsigned           unwritten_reads;
  int unsigned           rd_overtakes;
  int unsigned           rd_interleaves;
  int unsigned           b_overtakes;

  // Storage and bursts in flight
  logic            [7:0] mem               [addr_t];
  burst_t                rd_q              [     $];
  burst_t                aw_q              [     $];
  burst_t                b_q               [     $];
  wbeat_t                w_q               [     $];
  longint unsigned       cycle;
  int unsigned           r_number;
  int unsigned           b_number;

  // Backdoor
  function automatic void write_byte(addr_t addr, logic [7:0] data);
    mem[addr] = data;
  endfunction

  function automatic logic [7:0] read_byte(addr_t addr);
    return mem.exists(addr) ? mem[addr] : 8'h00;
  endfunction

  function automatic bit is_written(addr_t addr);
    return mem.exists(addr) != 0;
  endfunction

  function automatic void write_word(addr_t addr, data_t data);
    for (int unsigned i = 0; i < StrbW; i++) begin
      mem[addr+addr_t'(i)] = data[8*i+:8];
    end
  endfunction

  function automatic data_t read_word(addr_t addr);
    data_t data;
    for (int unsigned i = 0; i < StrbW; i++) begin
      data[8*i+:8] = read_byte(addr + addr_t'(i));
    end
    return data;
  endfunction

  function automatic void clear_memory();
    mem.delete();
  endfunction

  // Settings
  function automatic void set_read_latency(int unsigned min, int unsigned max);
    rd_lat_min = min;
    rd_lat_max = max;
  endfunction

  function automatic void set_write_latency(int unsigned min, int unsigned max);
    wr_lat_min = min;
    wr_lat_max = max;
  endfunction

  // Percentages: ready low on AR, AW and W, and idle cycles on R and B
  function automatic void set_stalls(int unsigned ar, int unsigned aw, int unsigned w,
                                     int unsigned r, int unsigned b);
    ar_stall_pct = ar;
    aw_stall_pct = aw;
    w_stall_pct = w;
    r_gap_pct = r;
    b_gap_pct = b;
  endfunction

  function automatic void set_ordering(bit reorder_ids, bit interleave_reads);
    reorder = reorder_ids;
    interleave = interleave_reads;
  endfunction

  // Timing from a generator of the model's own (xorshift), seeded here. Every
  // process of a Verilator model shares one $urandom stream, so without it
  // the model's draws follow whatever else the bench draws and in which order.
  function automatic void seed_timing(int unsigned seed);
    own_draws  = 1'b1;
    draw_state = (seed == 0) ? 32'h9E37_79B9 : seed;
  endfunction

  function automatic int unsigned draw();
    if (!own_draws) begin
      return $urandom;
    end
    draw_state ^= draw_state << 13;
    draw_state ^= draw_state >> 17;
    draw_state ^= draw_state << 5;
    return draw_state;
  endfunction

  // 0 to max
  function automatic int unsigned draw_range(int unsigned max);
    if (!own_draws) begin
      return $urandom_range(max);
    end
    return (max == 32'hFFFF_FFFF) ? draw() : draw() % (max + 1);
  endfunction

  // Error response for every access to bytes lo to hi - 1
  function automatic void add_error_range(bit write, addr_t lo, addr_t hi, logic [1:0] resp);
    err_ranges.push_back('{write: write, lo: lo, hi: hi, resp: resp});
  endfunction

  // Error response for the burst with this number, counted from 0 by the counters
  function automatic void add_error_burst(bit write, int unsigned number, logic [1:0] resp);
    if (write) begin
      wr_err_burst[number] = resp;
    end else begin
      rd_err_burst[number] = resp;
    end
  endfunction

  // Error response for one later burst of an ID, after skipping the given number of its bursts
  function automatic void add_error_id(bit write, int unsigned id, int unsigned skip,
                                       logic [1:0] resp);
    if (write) begin
      wr_err_id[id] = '{skip: skip, resp: resp};
    end else begin
      rd_err_id[id] = '{skip: skip, resp: resp};
    end
  endfunction

  // Error response for one later read burst that touches any of the ranges
  // given with add_read_nth_range, after skipping the given number of such bursts
  function automatic void add_read_nth_range(addr_t lo, addr_t hi);
    nth_lo.push_back(lo);
    nth_hi.push_back(hi);
  endfunction

  function automatic void arm_read_nth(int unsigned skip, logic [1:0] resp);
    nth_skip  = skip;
    nth_resp  = resp;
    nth_armed = 1'b1;
  endfunction

  function automatic void clear_errors();
    nth_lo.delete();
    nth_hi.delete();
    nth_armed = 1'b0;
    err_ranges.delete();
    rd_err_burst.delete();
    wr_err_burst.delete();
    rd_err_id.delete();
    wr_err_id.delete();
  endfunction

  function automatic logic [1:0] id_resp(bit write, int unsigned id);
    logic [1:0] resp = RespOkay;
    if (write && wr_err_id.exists(id)) begin
      if (wr_err_id[id].skip == 0) begin
        resp = wr_err_id[id].resp;
        wr_err_id.delete(id);
      end else begin
        wr_err_id[id].skip--;
      end
    end else if (!write && rd_err_id.exists(id)) begin
      if (rd_err_id[id].skip == 0) begin
        resp = rd_err_id[id].resp;
        rd_err_id.delete(id);
      end else begin
        rd_err_id[id].skip--;
      end
    end
    return resp;
  endfunction

  function automatic logic [1:0] nth_read_resp(burst_t b);
    bit touches = 1'b0;
    if (!nth_armed) begin
      return RespOkay;
    end
    for (int unsigned i = 0; i <= b.len; i++) begin
      addr_t a = beat_addr(b, i);
      foreach (nth_lo[r]) begin
        if (a < nth_hi[r] && nth_lo[r] < beat_end(b, a)) begin
          touches = 1'b1;
        end
      end
    end
    if (!touches) begin
      return RespOkay;
    end
    if (nth_skip != 0) begin
      nth_skip--;
      return RespOkay;
    end
    nth_armed = 1'b0;
    return nth_resp;
  endfunction

  function automatic int unsigned reads_in_flight();
    return rd_q.size();
  endfunction

  function automatic int unsigned writes_in_flight();
    return aw_q.size() + b_q.size();
  endfunction

  // Address arithmetic
  function automatic addr_t beat_addr(burst_t b, int unsigned beat);
    addr_t bytes = addr_t'(1) << b.size;
    addr_t aligned = b.addr & ~(bytes - 1'b1);
    addr_t total = bytes * (addr_t'(b.len) + 1'b1);
    addr_t lower = b.addr & ~(total - 1'b1);
    addr_t a = aligned + addr_t'(beat) * bytes;
    if (beat == 0 || b.burst == 2'b00) begin
      return b.addr;
    end
    if (b.burst == 2'b10 && a >= lower + total) begin
      a -= total;
    end
    return a;
  endfunction

  function automatic int unsigned lane(addr_t addr);
    return int'(addr % addr_t'(StrbW));
  endfunction

  // Lanes of a beat: from its address up to the end of its size container
  function automatic addr_t beat_end(burst_t b, addr_t a);
    addr_t bytes = addr_t'(1) << b.size;
    return (a & ~(bytes - 1'b1)) + bytes;
  endfunction

  function automatic logic [1:0] range_resp(bit write, addr_t lo, addr_t hi);
    foreach (err_ranges[i]) begin
      if (err_ranges[i].write == write && lo < err_ranges[i].hi && err_ranges[i].lo < hi) begin
        return err_ranges[i].resp;
      end
    end
    return RespOkay;
  endfunction

  function automatic int unsigned random_latency(int unsigned min, int unsigned max);
    return (max > min) ? min + draw_range(max - min) : min;
  endfunction

  function automatic bit chance(int unsigned pct);
    return draw_range(99) < pct;
  endfunction

  // Oldest burst of its ID whose latency has run out, picked at random among IDs.
  // Without reordering only the oldest burst of all may go.
  function automatic int pick(ref burst_t q[$], input bit random);
    int ready  [$];
    bit blocked[int unsigned];
    if (!random) begin
      return (q.size() != 0 && q[0].due <= cycle) ? 0 : -1;
    end
    foreach (q[i]) begin
      if (!blocked.exists(int'(q[i].id))) begin
        blocked[int'(q[i].id)] = 1'b1;
        if (q[i].due <= cycle) begin
          ready.push_back(i);
        end
      end
    end
    if (ready.size() == 0) begin
      return -1;
    end
    return ready[draw_range(ready.size()-1)];
  endfunction

  // A burst overtakes when an older burst of another ID has not started yet
  function automatic bit overtakes(ref burst_t q[$], input int i, input bit started_only);
    for (int j = 0; j < i; j++) begin
      if (q[j].id != q[i].id && (!started_only || q[j].beat == 0)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A beat interleaves when another burst is part way through
  function automatic bit interleaves(ref burst_t q[$], input int i);
    foreach (q[j]) begin
      if (j != i && q[j].beat != 0) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Without interleaving, a burst that has started runs to its end
  function automatic int started(ref burst_t q[$]);
    foreach (q[i]) begin
      if (q[i].beat != 0) begin
        return i;
      end
    end
    return -1;
  endfunction

  function automatic int find(ref burst_t q[$], input int unsigned number);
    foreach (q[i]) begin
      if (q[i].number == number) begin
        return i;
      end
    end
    return -1;
  endfunction

  // Read data of one beat, junk on an error
  function automatic data_t read_beat(burst_t b, addr_t a, logic [1:0] resp);
    data_t data = '0;
    if (resp != RespOkay) begin
      for (int unsigned i = 0; i < DataW; i += 32) begin
        data = (data << 32) | data_t'(draw());
      end
      return data;
    end
    for (addr_t x = a; x < beat_end(b, a); x++) begin
      if (!mem.exists(x)) begin
        unwritten_reads++;
      end
      data[8*lane(x)+:8] = read_byte(x);
    end
    return data;
  endfunction

  // Burst numbers start where the counters stand
  function automatic burst_t new_burst(logic [IdW-1:0] id, addr_t addr, logic [7:0] len,
                                       logic [2:0] size, logic [1:0] burst, bit write);
    burst_t b;
    logic [1:0] by_id;
    logic [1:0] by_nth;
    b.id = id;
    b.addr = addr;
    b.len = int'(len);
    b.size = int'(size);
    b.burst = burst;
    b.beat = 0;
    b.resp = RespOkay;
    b.number = write ? wr_bursts : rd_bursts;
    by_id = id_resp(write, int'(id));
    by_nth = write ? RespOkay : nth_read_resp(b);
    if (write && wr_err_burst.exists(b.number)) begin
      b.resp = wr_err_burst[b.number];
    end else if (!write && rd_err_burst.exists(b.number)) begin
      b.resp = rd_err_burst[b.number];
    end else if (by_id != RespOkay) begin
      b.resp = by_id;
    end else if (by_nth != RespOkay) begin
      b.resp = by_nth;
    end else if (write) begin
      for (int unsigned i = 0; i <= b.len && b.resp == RespOkay; i++) begin
        addr_t a = beat_addr(b, i);
        b.resp = range_resp(1'b1, a, beat_end(b, a));
      end
    end
    return b;
  endfunction

  // Write data goes to the oldest burst still short of beats. A burst with an
  // error response writes nothing.
  function automatic void take_write_data();
    while (w_q.size() != 0 && aw_q.size() != 0) begin
      wbeat_t w = w_q.pop_front();
      addr_t  a = beat_addr(aw_q[0], aw_q[0].beat);
      if (aw_q[0].resp == RespOkay) begin
        for (addr_t x = a; x < beat_end(aw_q[0], a); x++) begin
          if (w.strb[lane(x)]) begin
            mem[x] = w.data[8*lane(x)+:8];
          end
        end
      end
      wr_beats++;
      if (aw_q[0].beat == aw_q[0].len) begin
        burst_t b = aw_q.pop_front();
        b.due = cycle + longint'(random_latency(wr_lat_min, wr_lat_max));
        if (b.resp != RespOkay) begin
          wr_err_bursts++;
        end
        b_q.push_back(b);
      end else begin
        aw_q[0].beat++;
      end
    end
  endfunction

  // Chosen read beat and write response of the cycle
  int          r_pick;
  int          b_pick;
  addr_t       r_addr;
  logic  [1:0] r_resp;

  // Reset drops every burst in flight, while the memory and the counters stay
  // verilator lint_off BLKSEQ
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_q.delete();
      aw_q.delete();
      b_q.delete();
      w_q.delete();
      axi_arready_o <= 1'b0;
      axi_awready_o <= 1'b0;
      axi_wready_o  <= 1'b0;
      axi_rvalid_o  <= 1'b0;
      axi_bvalid_o  <= 1'b0;
      axi_rid_o     <= '0;
      axi_rdata_o   <= '0;
      axi_rresp_o   <= '0;
      axi_rlast_o   <= 1'b0;
      axi_bid_o     <= '0;
      axi_bresp_o   <= '0;
    end else begin
      cycle++;

      // Address and data phases
      if (axi_arvalid_i && axi_arready_o) begin
        rd_q.push_back(new_burst(
                       axi_arid_i, axi_araddr_i, axi_arlen_i, axi_arsize_i, axi_arburst_i, 1'b0));
        rd_q[rd_q.size()-1].due = cycle + longint'(random_latency(rd_lat_min, rd_lat_max));
        rd_bursts++;
      end
      if (axi_awvalid_i && axi_awready_o) begin
        aw_q.push_back(new_burst(
                       axi_awid_i, axi_awaddr_i, axi_awlen_i, axi_awsize_i, axi_awburst_i, 1'b1));
        wr_bursts++;
      end
      if (axi_wvalid_i && axi_wready_o) begin
        w_q.push_back('{data: axi_wdata_i, strb: axi_wstrb_i, last: axi_wlast_i});
      end
      take_write_data();

      axi_arready_o <= !chance(ar_stall_pct);
      axi_awready_o <= !chance(aw_stall_pct);
      axi_wready_o  <= !chance(w_stall_pct);

      // Read data
      if (axi_rvalid_o && axi_rready_i) begin
        r_pick = find(rd_q, r_number);
        rd_beats++;
        if (rd_q[r_pick].beat == rd_q[r_pick].len) begin
          rd_q.delete(r_pick);
        end else begin
          rd_q[r_pick].beat++;
        end
      end
      if (!axi_rvalid_o || axi_rready_i) begin
        r_pick = interleave ? -1 : started(rd_q);
        if (r_pick < 0) begin
          r_pick = pick(rd_q, reorder);
        end
        if (r_pick >= 0 && !chance(r_gap_pct)) begin
          r_addr = beat_addr(rd_q[r_pick], rd_q[r_pick].beat);
          r_resp = rd_q[r_pick].resp;
          if (r_resp == RespOkay) begin
            r_resp = range_resp(1'b0, r_addr, beat_end(rd_q[r_pick], r_addr));
          end
          if (r_resp != RespOkay) begin
            rd_err_beats++;
          end
          if (rd_q[r_pick].beat == 0 && overtakes(rd_q, r_pick, 1'b1)) begin
            rd_overtakes++;
          end
          if (interleaves(rd_q, r_pick)) begin
            rd_interleaves++;
          end
          r_number = rd_q[r_pick].number;
          axi_rvalid_o <= 1'b1;
          axi_rid_o    <= rd_q[r_pick].id;
          axi_rdata_o  <= read_beat(rd_q[r_pick], r_addr, r_resp);
          axi_rresp_o  <= r_resp;
          axi_rlast_o  <= (rd_q[r_pick].beat == rd_q[r_pick].len);
        end else begin
          axi_rvalid_o <= 1'b0;
        end
      end

      // Write responses
      if (axi_bvalid_o && axi_bready_i) begin
        b_pick = find(b_q, b_number);
        b_q.delete(b_pick);
      end
      if (!axi_bvalid_o || axi_bready_i) begin
        b_pick = pick(b_q, reorder);
        if (b_pick >= 0 && !chance(b_gap_pct)) begin
          if (overtakes(b_q, b_pick, 1'b0)) begin
            b_overtakes++;
          end
          b_number = b_q[b_pick].number;
          axi_bvalid_o <= 1'b1;
          axi_bid_o    <= b_q[b_pick].id;
          axi_bresp_o  <= b_q[b_pick].resp;
        end else begin
          axi_bvalid_o <= 1'b0;
        end
      end
    end
  end
  // verilator lint_on BLKSEQ

  initial begin
    rd_bursts = 0;
    wr_bursts = 0;
    rd_beats = 0;
    wr_beats = 0;
    rd_err_beats = 0;
    wr_err_bursts = 0;
    unwritten_reads = 0;
    rd_overtakes = 0;
    rd_interleaves = 0;
    b_overtakes = 0;
    nth_armed = 1'b0;
    cycle = 0;
    r_number = 0;
    b_number = 0;
  end

  uv_axi_checker #(
      .IdW      (IdW),
      .AddrW    (AddrW),
      .DataW    (DataW),
      .MaxReads (MaxReads),
      .MaxWrites(MaxWrites)
  ) u_checker (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .axi_awid_i   (axi_awid_i),
      .axi_awaddr_i (axi_awaddr_i),
      .axi_awlen_i  (axi_awlen_i),
      .axi_awsize_i (axi_awsize_i),
      .axi_awburst_i(axi_awburst_i),
      .axi_awlock_i (axi_awlock_i),
      .axi_awcache_i(axi_awcache_i),
      .axi_awprot_i (axi_awprot_i),
      .axi_awqos_i  (axi_awqos_i),
      .axi_awvalid_i(axi_awvalid_i),
      .axi_awready_i(axi_awready_o),
      .axi_wdata_i  (axi_wdata_i),
      .axi_wstrb_i  (axi_wstrb_i),
      .axi_wlast_i  (axi_wlast_i),
      .axi_wvalid_i (axi_wvalid_i),
      .axi_wready_i (axi_wready_o),
      .axi_bid_i    (axi_bid_o),
      .axi_bresp_i  (axi_bresp_o),
      .axi_bvalid_i (axi_bvalid_o),
      .axi_bready_i (axi_bready_i),
      .axi_arid_i   (axi_arid_i),
      .axi_araddr_i (axi_araddr_i),
      .axi_arlen_i  (axi_arlen_i),
      .axi_arsize_i (axi_arsize_i),
      .axi_arburst_i(axi_arburst_i),
      .axi_arlock_i (axi_arlock_i),
      .axi_arcache_i(axi_arcache_i),
      .axi_arprot_i (axi_arprot_i),
      .axi_arqos_i  (axi_arqos_i),
      .axi_arvalid_i(axi_arvalid_i),
      .axi_arready_i(axi_arready_o),
      .axi_rid_i    (axi_rid_o),
      .axi_rdata_i  (axi_rdata_o),
      .axi_rresp_i  (axi_rresp_o),
      .axi_rlast_i  (axi_rlast_o),
      .axi_rvalid_i (axi_rvalid_o),
      .axi_rready_i (axi_rready_i)
  );

endmodule
