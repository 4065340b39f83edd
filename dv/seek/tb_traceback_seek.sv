// Strip walk unit testbench
`include "uv_assert.svh"

// Checks uv_traceback_seek against the band of the interface specification
// (Traceback, item 3, and Scratch area), computed here in pair coordinates:
// strip t holds rows max(is, ie - 32t - 31) to ie - 32t, its window is
// columns max(js, top + dl) to min(je, bot + dh), and it takes n(t) + 67 words.
module tb_traceback_seek;
  import uv_pkg::*;

  localparam int StripRows = 32;
  localparam int Margin = 16;
  localparam int ExtraWords = 67;
  localparam int Window = 2048;
  localparam int RandomPairs = 400;
  localparam int FindsPerPair = 24;

  typedef struct {
    int is;
    int js;
    int ie;
    int je;
  } pair_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  logic                                    flush;
  logic                                    start;
  logic                                    find;
  uv_tb_pass_t                             pass;
  logic        [              TbWordW-1:0] target;
  logic        [         TbCkptPagesW-1:0] pages;
  logic                                    done;
  logic                                    busy;
  logic        [             TbStripW-1:0] ckpts;
  logic        [TbStripW+TbCkptPagesW-1:0] ckpt_pages;
  logic        [             TbStripW-1:0] strip;
  logic        [              TbWordW-1:0] word;

  uv_traceback_seek u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .flush_i     (flush),
      .start_i     (start),
      .find_i      (find),
      .pass_i      (pass),
      .target_i    (target),
      .pages_i     (pages),
      .done_o      (done),
      .busy_o      (busy),
      .ckpts_o     (ckpts),
      .ckpt_pages_o(ckpt_pages),
      .strip_o     (strip),
      .word_o      (word)
  );

  // Reference band of one pair
  int ref_width [$];
  int ref_first [$];
  bit ref_ckpt  [$];
  int ref_total;

  function automatic int max2(int a, int b);
    return a > b ? a : b;
  endfunction

  function automatic int min2(int a, int b);
    return a < b ? a : b;
  endfunction

  function automatic void reference(pair_t p);
    int ds = p.js - p.is;
    int de = p.je - p.ie;
    int dl = min2(ds, de) - Margin;
    int dh = max2(ds, de) + Margin;
    int w = 0;
    ref_width.delete();
    ref_first.delete();
    ref_ckpt.delete();
    for (int t = 0; p.ie - StripRows * t >= p.is; t++) begin
      int bot = p.ie - StripRows * t;
      int top = max2(p.is, bot - StripRows + 1);
      int n = min2(p.je, bot + dh) - max2(p.js, top + dl) + 1;
      int words = n + ExtraWords;
      int next_multiple = ((w + Window - 1) / Window) * Window;
      ref_width.push_back(n);
      ref_first.push_back(w);
      ref_ckpt.push_back(t >= 1 && next_multiple <= w + words - 1);
      w += words;
    end
    ref_total = w;
  endfunction

  // The banded pass as the engine forms it from the start and end cells
  function automatic uv_tb_pass_t band_pass(pair_t p);
    uv_tb_pass_t result;
    int ds = p.js - p.is;
    int de = p.je - p.ie;
    int dl = min2(ds, de) - Margin;
    int dh = max2(ds, de) + Margin;
    logic [255:0] noise = {
      $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
    };
    result             = uv_tb_pass_t'(noise[$bits(uv_tb_pass_t)-1:0]);
    result.rows        = QueryLenW'(p.ie - p.is + 1);
    result.cols        = ColW'(p.je - p.js + 1);
    result.band_en     = 1'b1;
    result.band_lo     = TbBandW'(de - dh);
    result.band_width  = TbBandW'(dh - dl);
    result.start_strip = '0;
    result.start_word  = '0;
    result.start_ckpt  = '0;
    return result;
  endfunction

  int errors = 0;
  int walks = 0;
  int pairs_with_ckpts = 0;
  int finds_past_strip0 = 0;
  int shared_strips = 0;
  int max_strips = 0;
  int max_words = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("[%0d] FAIL: %s", cycle, msg);
  endfunction

  function automatic string describe(pair_t p);
    return $sformatf("pair (%0d, %0d) to (%0d, %0d)", p.is, p.js, p.ie, p.je);
  endfunction

  // One walk, driven and sampled on the falling edge. It must take one cycle
  // per strip walked plus the pipeline.
  task automatic walk(bit find_mode, int target_word, int page_count, int strips_walked,
                      output bit timed_out);
    int cycles = 0;
    timed_out = 1'b0;
    @(negedge clk);
    start  = 1'b1;
    find   = find_mode;
    target = TbWordW'(target_word);
    pages  = TbCkptPagesW'(page_count);
    @(negedge clk);
    start  = 1'b0;
    find   = 1'($urandom_range(1));
    target = TbWordW'($urandom);
    pages  = TbCkptPagesW'($urandom);
    while (!done) begin
      @(negedge clk);
      cycles++;
      if (cycles > strips_walked + 8) begin
        timed_out = 1'b1;
        return;
      end
    end
    walks++;
    if (cycles > strips_walked + 2) begin
      fail($sformatf("%0d cycles for %0d strips", cycles, strips_walked));
    end
  endtask

  task automatic check_count(pair_t p, int page_count);
    int expect_ckpts = 0;
    bit timed_out;
    foreach (ref_ckpt[t]) expect_ckpts += ref_ckpt[t];
    walk(1'b0, 0, page_count, ref_ckpt.size(), timed_out);
    if (timed_out) begin
      fail($sformatf("%s: count walk never finished", describe(p)));
      return;
    end
    if (int'(ckpts) != expect_ckpts) begin
      fail($sformatf("%s: %0d checkpoint strips, expected %0d", describe(p), ckpts, expect_ckpts));
    end
    if (int'(ckpt_pages) != expect_ckpts * page_count) begin
      fail($sformatf(
           "%s: %0d checkpoint pages, expected %0d x %0d",
           describe(
               p
           ),
           ckpt_pages,
           expect_ckpts,
           page_count
           ));
    end
    if (int'(word) != ref_total) begin
      fail($sformatf("%s: %0d words in all, expected %0d", describe(p), word, ref_total));
    end
    if (expect_ckpts > 0) pairs_with_ckpts++;
  endtask

  task automatic check_find(pair_t p, int k);
    int target_word = k * Window;
    int s = 0;
    int ckpt_before = 0;
    bit timed_out;
    while (s + 1 < ref_first.size() && ref_first[s+1] <= target_word) begin
      ckpt_before += ref_ckpt[s];
      s++;
    end
    walk(1'b1, target_word, $urandom_range(1, 64), s + 1, timed_out);
    if (timed_out) begin
      fail($sformatf("%s: walk to word %0d never finished", describe(p), target_word));
      return;
    end
    if (int'(strip) != s || int'(word) != ref_first[s] || int'(ckpts) != ckpt_before) begin
      fail($sformatf(
           "%s: word %0d found in strip %0d from word %0d after %0d checkpoints, expected strip %0d from word %0d after %0d",
           describe(
               p
           ),
           target_word,
           strip,
           word,
           ckpts,
           s,
           ref_first[s],
           ckpt_before
           ));
    end
    if (s > 0 && !ref_ckpt[s]) begin
      fail($sformatf(
           "%s: word %0d lies in strip %0d, which is no checkpoint", describe(p), target_word, s));
    end
    if (s > 0) finds_past_strip0++;
  endtask

  task automatic check_pair(pair_t p);
    int windows;
    int ks[$];
    reference(p);
    pass = band_pass(p);
    max_strips = max2(max_strips, ref_width.size());
    max_words = max2(max_words, ref_total);
    foreach (ref_width[t]) begin
      if (ref_width[t] + ExtraWords > int'(Window)) shared_strips++;
    end
    check_count(p, $urandom_range(1, 64));

    // Every window when there are few, else the first, the last and a sample
    windows = (ref_total + Window - 1) / Window;
    if (windows <= FindsPerPair) begin
      for (int k = 0; k < windows; k++) ks.push_back(k);
    end else begin
      ks.push_back(0);
      ks.push_back(windows - 1);
      repeat (FindsPerPair - 2) ks.push_back($urandom_range(windows - 1));
    end
    ks.shuffle();
    foreach (ks[i]) check_find(p, ks[i]);
  endtask

  function automatic pair_t random_pair();
    pair_t p;
    int rows;
    int cols;
    int m;
    int n;
    unique case ($urandom_range(
        3
    ))
      0: begin
        m = $urandom_range(1, 300);
        n = $urandom_range(1, 1500);
      end
      1: begin
        m = $urandom_range(1, 2000);
        n = $urandom_range(1, 4000);
      end
      2: begin
        m = $urandom_range(1, 8192);
        n = $urandom_range(1, 65535);
      end
      default: begin
        m = 8192 - $urandom_range(40);
        n = 65535 - $urandom_range(40);
      end
    endcase
    rows = $urandom_range(1, m);
    cols = $urandom_range(1, n);
    p.is = $urandom_range(1, m - rows + 1);
    p.ie = p.is + rows - 1;
    p.js = $urandom_range(1, n - cols + 1);
    p.je = p.js + cols - 1;
    return p;
  endfunction

  // Spec examples, which check the reference itself
  task automatic check_reference();
    int widest = 0;
    int narrowest = 1 << 30;
    int ckpts_seen[$];
    reference('{is: 501, js: 1, ie: 1000, je: 1000});
    foreach (ref_width[t]) begin
      widest = max2(widest, ref_width[t]);
      narrowest = min2(narrowest, ref_width[t]);
      if (ref_ckpt[t]) ckpts_seen.push_back(t);
    end
    if (ref_width.size() != 16 || narrowest != 536 || widest != 564 || ref_total != 10052 ||
        ckpts_seen !=
        '{3, 6, 9, 13}
        ) begin
      fail($sformatf(
           "reference: %0d strips of %0d to %0d columns, %0d words, checkpoints %p",
           ref_width.size(),
           narrowest,
           widest,
           ref_total,
           ckpts_seen
           ));
    end
    reference('{is: 1, js: 1, ie: 40, je: 40});
    if (ref_width.size() != 2 || ref_width[0] != 40 || ref_width[1] != 24) begin
      fail($sformatf("reference: strips %p for (1, 1) to (40, 40)", ref_width));
    end
  endtask

  // A flush in the middle of a walk leaves the next walk unaffected
  task automatic check_flush();
    pair_t p = '{is: 1, js: 1, ie: 8192, je: 65535};
    reference(p);
    pass = band_pass(p);
    @(negedge clk);
    start = 1'b1;
    find  = 1'b0;
    pages = 7;
    @(negedge clk);
    start = 1'b0;
    repeat ($urandom_range(1, 100)) @(negedge clk);
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    if (busy || done) fail("flush: walk still busy or done after the flush");
    check_count(p, 64);
    check_find(p, (ref_total - 1) / Window);
  endtask

  initial begin
    bit timed_out;
    flush  = 1'b0;
    start  = 1'b0;
    find   = 1'b0;
    pass   = '0;
    target = '0;
    pages  = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    check_reference();

    // Shapes of the specification and the extremes
    check_pair('{is: 501, js: 1, ie: 1000, je: 1000});
    check_pair('{is: 1, js: 1, ie: 40, je: 40});
    check_pair('{is: 1, js: 1, ie: 1, je: 1});
    check_pair('{is: 1, js: 1, ie: 8192, je: 65535});
    check_pair('{is: 8192, js: 1, ie: 8192, je: 65535});
    check_pair('{is: 1, js: 65535, ie: 8192, je: 65535});
    check_pair('{is: 1, js: 1, ie: 1000, je: 1000});
    check_pair('{is: 33, js: 1, ie: 8192, je: 2000});
    check_pair('{is: 1, js: 30000, ie: 8192, je: 30100});

    for (int i = 0; i < RandomPairs; i++) check_pair(random_pair());

    check_flush();

    $display(
        "seek: %0d walks, %0d pairs with checkpoints, %0d finds past strip 0, %0d strips over a window, at most %0d strips and %0d words",
        walks, pairs_with_ckpts, finds_past_strip0, shared_strips, max_strips, max_words);
    if (pairs_with_ckpts == 0 || finds_past_strip0 == 0 || shared_strips == 0 || max_strips != 256) begin
      fail("stimulus missed checkpoints, finds past strip 0, wide strips or the longest query");
    end
    if (errors != 0) $fatal(1, "seek: %0d errors", errors);
    $display("seek: pass");
    $finish;
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > 50_000_000) $fatal(1, "seek: watchdog at cycle %0d", cycle);
  end

endmodule
