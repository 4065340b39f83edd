// Jobs, memory images, reference model hooks and result checks for the top testbench
package uv_tb_pkg;

  // Reference model
  import "DPI-C" function int uv_model_new_job(
    input int nucleotide,
    input int gap_open,
    input int gap_ext,
    input int threshold,
    input int fwd,
    input int rev
  );
  import "DPI-C" function void uv_model_free_job(input int handle);
  import "DPI-C" function void uv_model_set_score(
    input int handle,
    input int query_res,
    input int db_res,
    input int score
  );
  import "DPI-C" function void uv_model_set_nucleotide_scores(
    input int handle,
    input int match,
    input int mismatch,
    input int nscore
  );
  import "DPI-C" function void uv_model_add_query_residue(
    input int handle,
    input int residue
  );
  import "DPI-C" function void uv_model_begin_sequence(
    input int handle,
    input int index,
    input longint addr
  );
  import "DPI-C" function void uv_model_add_sequence_residue(
    input int handle,
    input int residue
  );
  import "DPI-C" function void uv_model_run(input int handle);
  import "DPI-C" function int uv_model_num_results(input int handle);
  import "DPI-C" function int uv_model_num_hits(input int handle);
  import "DPI-C" function int uv_model_num_list(input int handle);
  import "DPI-C" function int uv_model_list_result(
    input int handle,
    input int rank
  );
  import "DPI-C" function void uv_model_get_result(
    input int handle,
    input int k,
    output int index,
    output int strand,
    output int score,
    output int sat,
    output int end_col,
    output longint exact,
    output int max_columns,
    output int len,
    output longint addr,
    output int is_hit
  );
  import "DPI-C" function void uv_model_exact_end(
    input  int handle,
    input  int k,
    output int score,
    output int limit,
    output int end_row,
    output int end_col
  );
  import "DPI-C" function void uv_model_row_state(
    input int handle,
    input int k,
    input int rows
  );
  import "DPI-C" function int uv_model_row_h(input int j);
  import "DPI-C" function int uv_model_row_f(input int j);
  import "DPI-C" function void uv_model_row_best(
    output int score,
    output int col
  );
  import "DPI-C" function int uv_model_new_packed_job(
    input int nucleotide,
    input int gap_open,
    input int gap_ext,
    input int fwd,
    input int rev
  );
  import "DPI-C" function int uv_model_add_packed_query(
    input int handle,
    input int threshold
  );
  import "DPI-C" function void uv_model_set_query_addr(
    input int handle,
    input int q,
    input longint addr
  );
  import "DPI-C" function int uv_model_packed_code(
    input int handle,
    input int pes,
    input int alpha,
    input longint table_addr
  );
  import "DPI-C" function int uv_model_result_query(
    input int handle,
    input int k
  );
  import "DPI-C" function int uv_model_query_num_list(
    input int handle,
    input int q
  );
  import "DPI-C" function int uv_model_query_list_result(
    input int handle,
    input int q,
    input int rank
  );
  import "DPI-C" function void uv_model_clear_runs();
  import "DPI-C" function void uv_model_add_run(
    input int op,
    input int len
  );
  import "DPI-C" function int uv_model_rescore(
    input  int handle,
    input  int k,
    input  int start_row,
    input  int start_col,
    input  int end_row,
    input  int end_col,
    input  int band_margin,
    output int score
  );

  // Register map
  localparam int unsigned RegId = 'h000;
  localparam int unsigned RegCtrl = 'h004;
  localparam int unsigned RegStatus = 'h008;
  localparam int unsigned RegIrqStatus = 'h010;
  localparam int unsigned RegIrqEnable = 'h014;
  localparam int unsigned RegErrInfo = 'h018;
  localparam int unsigned RegSpillLo = 'h020;
  localparam int unsigned RegSpillHi = 'h024;
  localparam int unsigned RegSpillSize = 'h028;
  localparam int unsigned RegScrLo = 'h030;
  localparam int unsigned RegScrHi = 'h034;
  localparam int unsigned RegScrSize = 'h038;
  localparam int unsigned RegSqBaseLo = 'h00;
  localparam int unsigned RegSqBaseHi = 'h04;
  localparam int unsigned RegSqSize = 'h08;
  localparam int unsigned RegSqTail = 'h0C;
  localparam int unsigned RegSqHead = 'h10;
  localparam int unsigned RegQStatus = 'h14;
  localparam int unsigned RegQCtrl = 'h18;
  localparam int unsigned RegQDone = 'h1C;
  localparam int unsigned RegPerfBusy = 'h200;
  localparam int unsigned RegPerfAdv = 'h208;
  localparam int unsigned RegPerfCells = 'h210;
  localparam int unsigned RegPerfStallIn = 'h218;
  localparam int unsigned RegPerfStallOut = 'h21C;
  localparam int unsigned RegPerfSetup = 'h220;
  localparam int unsigned RegPerfSeqs = 'h224;
  localparam int unsigned RegPerfHits = 'h228;
  localparam int unsigned RegPerfTb = 'h22C;
  localparam int unsigned RegPerfCtrl = 'h230;

  function automatic int unsigned queue_reg(int q, int unsigned offset);
    return 'h100 + 'h20 * q + offset;
  endfunction

  // Completion codes
  localparam int CodeOk = 0;
  localparam int CodeBadDescriptor = 1;
  localparam int CodeBadLength = 2;
  localparam int CodeInvalidResidue = 3;
  localparam int CodeBusError = 4;
  localparam int CodeSpillOverflow = 5;
  localparam int CodeRingOverflow = 6;
  localparam int CodeAborted = 7;

  // Failing clients in ERR_INFO
  localparam int ClientCommand = 0;
  localparam int ClientProfile = 1;
  localparam int ClientStreamHeaders = 2;
  localparam int ClientStreamA = 3;
  localparam int ClientStreamB = 4;
  localparam int ClientRefill = 5;
  localparam int ClientSpill = 8;
  localparam int ClientResult = 10;

  localparam int SlotBytes = 32;

  // Packed jobs: descriptor bits, query table entry fields, the query index of
  // records, and the array's groups
  localparam int DescPackedBit = 4;
  localparam int DescQcountLo = 176;
  localparam int DescQcountWidth = 4;
  localparam int TableEntryBytes = 16;
  localparam int TableAddrLo = 0;
  localparam int TableAddrWidth = 48;
  localparam int TableLenLo = 64;
  localparam int TableLenWidth = 16;
  localparam int TableThresholdLo = 96;
  localparam int TableThresholdWidth = 10;
  localparam int RecordQueryLo = 12;
  localparam int RecordQueryWidth = 3;
  localparam int PackedGroups = 8;
  localparam int PackedQueriesMax = 8;
  localparam int TopK = 64;
  localparam byte unsigned Poison = 8'hA5;

  // Check bookkeeping
  int checks_passed;
  int checks_failed;
  int messages_left = 60;

  function automatic void check(bit ok, string what);
    if (ok) begin
      checks_passed++;
    end else begin
      checks_failed++;
      if (messages_left > 0) begin
        messages_left--;
        $display("[%0t] FAIL %s", $time, what);
      end
    end
  endfunction

  function automatic void note(string what);
    $display("[%0t] %s", $time, what);
    $fflush();
  endfunction

  // Seeds are named, the number is a hash of the name
  function automatic int unsigned seed_of(string name);
    int unsigned hash = 32'h811C9DC5;
    foreach (name[k]) hash = (hash ^ name[k]) * 32'h01000193;
    return hash;
  endfunction

  function automatic int rand_range(int lo, int hi);
    return lo + int'($urandom_range(hi - lo, 0));
  endfunction

  function automatic int signed_field(int unsigned value, int width);
    return (value >= (1 << (width - 1))) ? int'(value) - (1 << width) : int'(value);
  endfunction

  // Bit field of a little-endian byte image
  function automatic longint unsigned get_bits(const ref byte unsigned bytes[], input int base,
                                               input int lo, input int width);
    longint unsigned value = 0;
    for (int k = 0; k < width; k++) begin
      int bit_index = lo + k;
      if (bytes[base+bit_index/8][bit_index%8]) value[k] = 1'b1;
    end
    return value;
  endfunction

  // Wait states of every APB access, counted from the first access cycle
  localparam int unsigned ApbWaitStates = 1;

  // APB4 requester and interrupt wait. Methods stay out of line, which keeps the
  // test code that calls them small enough to compile quickly.
  class uv_apb_driver;
    localparam int MaxWaits = 1000;

    virtual uv_apb_if vif;
    int unsigned last_access_cycle;
    int last_waits;
    int access_errors;
    bit abandoned;
    int unsigned restarts;
    int unsigned back_to_back;
    realtime done_time;

    function new(virtual uv_apb_if vif);
      this.vif = vif;
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      vif.pwrite = 1'b0;
      vif.paddr = '0;
      vif.pwdata = '0;
      vif.pstrb = '0;
      vif.pprot = '0;
      done_time = -1.0;
    endfunction

    // One transfer, started right after a rising edge, so the setup phase is
    // the next cycle. last_access_cycle is the cycle whose edge completes it.
    // PREADY, PRDATA and PSLVERR are sampled at the falling edge, where the
    // block's registered outputs have settled, so the result does not depend
    // on the order the simulator runs the processes of a rising edge in. A
    // reset seen in the access phase abandons the transfer with PSEL low.
    task transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                  input logic [3:0] strb, output logic [31:0] rdata, output bit err);
      int waits = 0;
      abandoned = 1'b0;
      done_time = -1.0;
      rdata = '0;
      err = 1'b0;
      vif.psel <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite <= write;
      vif.paddr <= addr;
      vif.pwdata <= write ? wdata : 32'($urandom);
      vif.pstrb <= write ? strb : 4'h0;
      vif.pprot <= 3'($urandom);
      @(posedge vif.clk_i);
      vif.penable <= 1'b1;
      forever begin
        @(negedge vif.clk_i);
        if (!vif.rst_n) begin
          abandoned = 1'b1;
          break;
        end
        if (vif.pready) begin
          rdata = vif.prdata;
          err   = vif.pslverr;
          @(posedge vif.clk_i);
          done_time = $realtime;
          break;
        end
        waits++;
        if (waits > MaxWaits) begin
          access_errors++;
          $display("[%0t] FAIL APB transfer to %03h has no PREADY after %0d cycles", $time, addr,
                   MaxWaits);
          @(posedge vif.clk_i);
          break;
        end
        @(posedge vif.clk_i);
      end
      last_waits = waits;
      last_access_cycle = vif.cycle;
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
      vif.pwrite <= 1'b0;
    endtask

    // Idle cycles ahead of a transfer. With none right after a completion, the
    // setup phase follows at once and PSEL stays high.
    task idle_before(int idle);
      if (idle == 0 && done_time == $realtime) begin
        back_to_back++;
        return;
      end
      @(posedge vif.clk_i);
      repeat (idle - 1) @(posedge vif.clk_i);
    endtask

    // Transfer abandoned by a reset, started again once the reset ends
    task request(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                 input logic [3:0] strb, input int idle, output logic [31:0] rdata, output bit err);
      idle_before(idle);
      forever begin
        transfer(write, addr, wdata, strb, rdata, err);
        if (!abandoned) break;
        restarts++;
        wait (vif.rst_n);
        @(posedge vif.clk_i);
      end
    endtask

    task write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
               output bit err, input int idle = 1);
      logic [31:0] unused;
      request(1'b1, addr, data, strb, idle, unused, err);
    endtask

    task read(input logic [11:0] addr, output logic [31:0] data, output bit err,
              input int idle = 1);
      request(1'b0, addr, '0, 4'h0, idle, data, err);
    endtask

    // Waits for irq_o; seen stays 0 on timeout
    task wait_irq(input int unsigned timeout, output bit seen);
      seen = 1'b0;
      for (int unsigned waited = 0; waited < timeout; waited++) begin
        if (vif.irq) begin
          seen = 1'b1;
          break;
        end
        @(posedge vif.clk_i);
      end
    endtask
  endclass

  // Memory image pieces, written through the backdoor
  class uv_chunk;
    longint unsigned addr;
    byte unsigned data[];

    function new(longint unsigned addr, int bytes);
      this.addr = addr;
      data = new[bytes];
    endfunction
  endclass

  // Bump allocator over one address window
  class uv_alloc;
    longint unsigned next;

    function new(longint unsigned base);
      next = base;
    endfunction

    function longint unsigned take(longint unsigned bytes, longint unsigned align = 16,
                                   longint unsigned gap = 0);
      longint unsigned addr = next + gap;
      addr = (addr + align - 1) / align * align;
      next = addr + bytes;
      return addr;
    endfunction
  endclass

  class uv_sequence;
    int index;
    int len;
    int header_len;
    byte unsigned residues[];
    longint unsigned addr;
    bit junk_padding;

    function new(int len);
      this.len   = len;
      header_len = len;
      residues   = new[len];
    endfunction

    function int record_bytes(bit nucleotide);
      int data_bytes = nucleotide ? (header_len + 1) / 2 : header_len;
      return 16 + (data_bytes + 15) / 16 * 16;
    endfunction
  endclass

  // One entry of a packed job's query table. LEN in the table is the residue
  // count unless a test sets table_len to another value.
  class uv_query;
    byte unsigned residues[];
    int threshold = 1;
    int table_len = -1;
    int addr_offset;
    longint unsigned addr;

    function new(int len);
      residues = new[len];
    endfunction
  endclass

  // One job: descriptor fields, inputs, layout and expected results
  class uv_job;
    bit nucleotide;
    int pes;
    string name;

    int tb_sel;
    int fwd = 1;
    int rev;
    int alpha = 20;
    int qlen;
    int gap_open = 11;
    int gap_ext = 1;
    int threshold = 1;
    int match = 2;
    int mismatch = -3;
    int nscore = -1;
    int unsigned tag;
    longint unsigned query_addr;
    longint unsigned segs_addr;
    longint unsigned matrix_addr;
    longint unsigned ring_addr;
    int nsegs;
    int ring_size;
    bit junk_reserved;
    bit [511:0] desc_xor;

    int queue;
    int slot;
    int expect_code;
    bit expect_reg_only;

    byte unsigned query[];
    byte unsigned matrix[1024];
    uv_sequence seqs[$];
    longint unsigned seg_addr[$];
    longint unsigned seg_bytes[$];
    longint unsigned seg_entry_xor[$];
    uv_chunk image[$];
    int model;
    int result_of[longint];

    // Packed jobs: the query table replaces the query, QLEN and THRESHOLD
    bit is_packed;
    uv_query queries[$];
    longint unsigned table_addr;
    int table_offset;
    bit [127:0] table_xor[$];
    int ignored_qlen = -1;
    int ignored_threshold = -1;

    function new(bit nucleotide, string name);
      this.nucleotide = nucleotide;
      this.name = name;
      pes = nucleotide ? 512 : 128;
      tag = $urandom;
      if (nucleotide) alpha = 5;
    endfunction

    // Inputs
    function void random_query(int len);
      qlen  = len;
      query = new[len];
      foreach (query[k]) query[k] = random_residue();
    endfunction

    function byte unsigned random_residue();
      if (nucleotide) return ($urandom_range(15, 0) == 0) ? 8'd4 : 8'($urandom_range(3, 0));
      return 8'($urandom_range(alpha - 1, 0));
    endfunction

    function uv_sequence add_random_sequence(int len);
      uv_sequence seq = new(len);
      foreach (seq.residues[k]) seq.residues[k] = random_residue();
      seqs.push_back(seq);
      return seq;
    endfunction

    function uv_sequence add_sequence(byte unsigned residues[]);
      uv_sequence seq = new(residues.size());
      seq.residues = residues;
      seqs.push_back(seq);
      return seq;
    endfunction

    // Sequence that holds a stretch of the query, to reach high scores
    function uv_sequence add_query_copy(int lead, int from, int count, int trail);
      uv_sequence seq = new(lead + count + trail);
      foreach (seq.residues[k]) seq.residues[k] = random_residue();
      for (int k = 0; k < count; k++) seq.residues[lead+k] = query[from+k];
      seqs.push_back(seq);
      return seq;
    endfunction

    // Query of a packed job, placed in table order
    function uv_query add_query(int len, int threshold);
      uv_query entry = new(len);
      foreach (entry.residues[k]) entry.residues[k] = random_residue();
      entry.threshold = threshold;
      is_packed = 1'b1;
      queries.push_back(entry);
      return entry;
    endfunction

    function int group_size();
      return pes / PackedGroups;
    endfunction

    function int groups_of(int len);
      return (len + group_size() - 1) / group_size();
    endfunction

    // Sequence that holds a stretch of packed query q
    function uv_sequence add_packed_copy(int q, int lead, int from, int count, int trail);
      uv_sequence seq = new(lead + count + trail);
      foreach (seq.residues[k]) seq.residues[k] = random_residue();
      for (int k = 0; k < count; k++) seq.residues[lead+k] = queries[q].residues[from+k];
      seqs.push_back(seq);
      return seq;
    endfunction

    // Query length of result k
    function int query_len_of(int k);
      if (!is_packed) return qlen;
      return queries[uv_model_result_query(model, k)].residues.size();
    endfunction

    // Matrix with a positive diagonal and mostly negative, slightly asymmetric off-diagonal
    function void blosum_like_matrix();
      for (int q = 0; q < 32; q++) begin
        for (int d = 0; d < 32; d++) begin
          int score;
          if (q == d) score = rand_range(5, 12);
          else if ($urandom_range(3, 0) == 0) score = rand_range(-1, 3);
          else score = rand_range(-4, -1);
          set_score(q, d, score);
        end
      end
    endfunction

    function void set_score(int q, int d, int score);
      matrix[32*q+d] = {2'($urandom), 6'(score)};
    endfunction

    function int score_of(int q, int d);
      return signed_field(matrix[32*q+d][5:0], 6);
    endfunction

    // Layout in memory: query, matrix, segments with their records, list, ring
    function void place(uv_alloc alloc, int segments, int ring_slots = -1, int empty_at = -1);
      int per_segment;
      int seq_index = 0;

      if (is_packed) begin
        foreach (queries[q]) begin
          int bytes = residue_bytes(queries[q].residues.size()) + queries[q].addr_offset;
          queries[q].addr = alloc.take(bytes > 0 ? bytes : 16, 16, 16 * $urandom_range(4, 0));
        end
        table_addr = alloc.take(
            TableEntryBytes * (queries.size() > 0 ? queries.size() : 1),
            16,
            16 * $urandom_range(
                4, 0)
        );
        query_addr = table_addr + table_offset;
      end else begin
        query_addr = alloc.take(nucleotide ? (qlen + 1) / 2 : qlen, 16, 16 * $urandom_range(4, 0));
      end
      if (!nucleotide) matrix_addr = alloc.take(1024, 16, 16 * $urandom_range(4, 0));
      else matrix_addr = 48'h0000_0BAD_0000 + 16 * $urandom_range(64, 0);

      seg_addr.delete();
      seg_bytes.delete();
      nsegs = segments;
      per_segment = (seqs.size() + segments - 1) / (segments > 1 ? segments - (empty_at >= 0) : 1);
      for (int s = 0; s < segments; s++) begin
        int count = (s == segments - 1) ? seqs.size() - seq_index : per_segment;
        longint unsigned bytes = 0;
        longint unsigned base;
        if (s == empty_at) count = 0;
        if (seq_index + count > seqs.size()) count = seqs.size() - seq_index;
        if (count < 0) count = 0;
        for (int k = seq_index; k < seq_index + count; k++)
        bytes += seqs[k].record_bytes(nucleotide);
        base = alloc.take(bytes, 16, 16 * $urandom_range(300, 0));
        seg_addr.push_back(base);
        seg_bytes.push_back(bytes);
        for (int k = seq_index; k < seq_index + count; k++) begin
          seqs[k].addr  = base;
          seqs[k].index = k;
          base += seqs[k].record_bytes(nucleotide);
        end
        seq_index += count;
      end
      segs_addr = alloc.take(16 * segments, 16, 16 * $urandom_range(4, 0));

      if (ring_slots < 0) ring_slots = expected_records() + 1 + $urandom_range(8, 0);
      ring_size = ring_slots;
      ring_addr =
          alloc.take(SlotBytes * (ring_slots > 0 ? ring_slots : 1), 32, 32 * $urandom_range(4, 0));
    endfunction

    function int residue_bytes(int count);
      return nucleotide ? (count + 1) / 2 : count;
    endfunction

    // Reference results
    function void run_model();
      if (model != 0) uv_model_free_job(model);
      if (is_packed) model = uv_model_new_packed_job(int'(nucleotide), gap_open, gap_ext, fwd, rev);
      else model = uv_model_new_job(int'(nucleotide), gap_open, gap_ext, threshold, fwd, rev);
      if (nucleotide) begin
        uv_model_set_nucleotide_scores(model, match, mismatch, nscore);
      end else begin
        for (int q = 0; q < 32; q++)
        for (int d = 0; d < 32; d++) uv_model_set_score(model, q, d, score_of(q, d));
      end
      if (is_packed) begin
        foreach (queries[q]) begin
          void'(uv_model_add_packed_query(model, queries[q].threshold));
          uv_model_set_query_addr(model, q, longint'(queries[q].addr + queries[q].addr_offset));
          foreach (queries[q].residues[k])
          uv_model_add_query_residue(model, queries[q].residues[k]);
        end
      end else begin
        foreach (query[k]) uv_model_add_query_residue(model, query[k]);
      end
      foreach (seqs[k]) begin
        uv_model_begin_sequence(model, k, longint'(seqs[k].addr));
        foreach (seqs[k].residues[j]) uv_model_add_sequence_residue(model, seqs[k].residues[j]);
      end
      uv_model_run(model);
      result_of.delete();
      for (int k = 0; k < uv_model_num_results(model); k++)
      result_of[result_key(uv_model_result_query(model, k), result_field(k, "index"),
                           result_field(k, "strand"))] = k;
    endfunction

    function longint result_key(int q, longint index, longint strand);
      return (2 * index + strand) * PackedGroups + q;
    endfunction

    // Completion code that the model expects from the table and the queries
    function int packed_code();
      if (model == 0) run_model();
      return uv_model_packed_code(model, pes, alpha, longint'(query_addr));
    endfunction

    function int expected_records();
      if (model == 0) run_model();
      return uv_model_num_hits(model) + uv_model_num_list(model);
    endfunction

    // Descriptor
    function bit [511:0] descriptor();
      bit [511:0] d = '0;
      if (junk_reserved) begin
        for (int k = 0; k < 16; k++) d[32*k+:32] = $urandom;
      end
      d[1:0] = 2'(tb_sel);
      d[2] = fwd[0];
      d[3] = rev[0];
      d[7:4] = junk_reserved ? d[7:4] : 4'h0;
      d[DescPackedBit] = is_packed;
      d[13:8] = 6'(alpha);
      d[29:16] = is_packed ? 14'(ignored_qlen >= 0 ? ignored_qlen : $urandom) : 14'(qlen);
      d[37:32] = 6'(gap_open);
      d[45:40] = 6'(gap_ext);
      d[57:48] = is_packed ? 10'(ignored_threshold >= 0 ? ignored_threshold : $urandom) : 10'(threshold);
      d[69:64] = 6'(match);
      d[77:72] = 6'(mismatch);
      d[85:80] = 6'(nscore);
      d[127:96] = tag;
      d[175:128] = 48'(query_addr);
      d[239:192] = 48'(segs_addr);
      d[255:240] = 16'(nsegs);
      d[303:256] = 48'(matrix_addr);
      d[367:320] = 48'(ring_addr);
      d[407:384] = 24'(ring_size);
      if (!junk_reserved) begin
        d[511:408] = '0;
        d[383:368] = '0;
      end
      if (is_packed) d[DescQcountLo+:DescQcountWidth] = DescQcountWidth'(queries.size());
      return d ^ desc_xor;
    endfunction

    // Memory image of the job's inputs and a poisoned result ring
    function void build_image();
      uv_chunk chunk;
      image.delete();

      if (is_packed) begin
        build_table();
      end else begin
        chunk = new(query_addr, nucleotide ? (qlen + 1) / 2 : qlen);
        pack_residues(chunk.data, 0, query, query.size());
        image.push_back(chunk);
      end

      if (!nucleotide) begin
        chunk = new(matrix_addr, 1024);
        foreach (matrix[k]) chunk.data[k] = matrix[k];
        image.push_back(chunk);
      end

      chunk = new(segs_addr, 16 * nsegs);
      for (int s = 0; s < nsegs; s++) begin
        bit [127:0] entry = '0;
        if (junk_reserved) entry = {$urandom, $urandom, $urandom, $urandom};
        entry[47:0]  = 48'(s < seg_addr.size() ? seg_addr[s] : 0);
        entry[95:64] = 32'(s < seg_bytes.size() ? seg_bytes[s] : 0);
        if (s < seg_entry_xor.size()) entry[63:0] = entry[63:0] ^ seg_entry_xor[s];
        for (int b = 0; b < 16; b++) chunk.data[16*s+b] = entry[8*b+:8];
      end
      image.push_back(chunk);

      foreach (seqs[k]) begin
        // Sized from the stored residues: a test may raise the header's length
        // past its segment, and the image must still end where the layout does
        int data_bytes = nucleotide ? (seqs[k].len + 1) / 2 : seqs[k].len;
        int bytes = 16 + (data_bytes + 15) / 16 * 16;
        chunk = new(seqs[k].addr, bytes);
        for (int b = 2; b < 16; b++) chunk.data[b] = 8'($urandom);
        chunk.data[0] = seqs[k].header_len[7:0];
        chunk.data[1] = seqs[k].header_len[15:8];
        for (int b = 16; b < bytes; b++) chunk.data[b] = seqs[k].junk_padding ? 8'hFF : 8'h00;
        if (nucleotide && seqs[k].len % 2 == 1 && data_bytes > 0)
          chunk.data[16+data_bytes-1] = seqs[k].junk_padding ? 8'hF0 : 8'h00;
        pack_residues(chunk.data, 16, seqs[k].residues, seqs[k].len);
        image.push_back(chunk);
      end

      if (ring_size > 0 && ring_size < 100000 && ring_addr + SlotBytes * ring_size < 64'h1_0000_0000_0000) begin
        chunk = new(ring_addr, SlotBytes * ring_size);
        foreach (chunk.data[b]) chunk.data[b] = Poison;
        image.push_back(chunk);
      end
    endfunction

    // Query table and the residues of every query. Junk goes into the reserved
    // bits of the entries with the descriptor's.
    function void build_table();
      uv_chunk chunk = new(table_addr, TableEntryBytes * queries.size());
      foreach (queries[q]) begin
        bit [127:0] entry = '0;
        uv_chunk residues;
        if (junk_reserved) entry = {$urandom, $urandom, $urandom, $urandom};
        entry[TableAddrLo+:TableAddrWidth] = TableAddrWidth'(queries[q].addr + queries[q].addr_offset);
        entry[TableLenLo+:TableLenWidth] = TableLenWidth'(
            queries[q].table_len >= 0 ? queries[q].table_len : queries[q].residues.size());
        entry[TableThresholdLo+:TableThresholdWidth] = TableThresholdWidth'(queries[q].threshold);
        if (q < table_xor.size()) entry ^= table_xor[q];
        for (int b = 0; b < TableEntryBytes; b++) chunk.data[TableEntryBytes*q+b] = entry[8*b+:8];
        residues = new(queries[q].addr + queries[q].addr_offset,
                       residue_bytes(queries[q].residues.size()));
        pack_residues(residues.data, 0, queries[q].residues, queries[q].residues.size());
        image.push_back(residues);
      end
      image.push_back(chunk);
    endfunction

    function void pack_residues(ref byte unsigned data[], input int base,
                                input byte unsigned residues[], input int count);
      for (int k = 0; k < count; k++) begin
        if (nucleotide) begin
          if (k % 2 == 0) data[base+k/2][3:0] = residues[k][3:0];
          else data[base+k/2][7:4] = residues[k][3:0];
        end else begin
          data[base+k] = residues[k];
        end
      end
    endfunction

    // Ring contents against the model. ring holds slots 0 to ring_size - 1.
    function void check_ring(const ref byte unsigned ring[], input int code, input int desc_index);
      int records;
      int hits;
      int hit_seen[int];
      int rank_seen[int];
      int model_hits;
      int model_list;
      string where = $sformatf("%s completion", name);

      check(get_bits(ring, 0, 0, 8) == 'h80, $sformatf(
            "%s: TYPE %0h", where, get_bits(ring, 0, 0, 8)));
      check(get_bits(ring, 0, 8, 8) == code, $sformatf(
            "%s: CODE %0d, expected %0d", where, get_bits(ring, 0, 8, 8), code));
      check(get_bits(ring, 0, 16, 2) == queue, $sformatf(
            "%s: QUEUE %0d, expected %0d", where, get_bits(ring, 0, 16, 2), queue));
      check(get_bits(ring, 0, 32, 32) == tag, $sformatf(
            "%s: TAG %0h, expected %0h", where, get_bits(ring, 0, 32, 32), tag));
      check(get_bits(ring, 0, 128, 16) == desc_index, $sformatf(
            "%s: INDEX %0d, expected %0d", where, get_bits(ring, 0, 128, 16), desc_index));
      check(get_bits(ring, 0, 18, 14) == 0 && get_bits(ring, 0, 144, 64) == 0 && get_bits(
            ring, 0, 208, 48) == 0, $sformatf("%s: reserved bits set", where));
      records = int'(get_bits(ring, 0, 64, 32));
      hits = int'(get_bits(ring, 0, 96, 32));
      if (code != CodeOk) begin
        check(records == 0 && hits == 0, $sformatf(
              "%s: RECORDS %0d HITS %0d with code %0d", where, records, hits, code));
        return;
      end

      if (model == 0) run_model();
      model_hits = uv_model_num_hits(model);
      model_list = uv_model_num_list(model);
      check(hits == model_hits, $sformatf("%s: HITS %0d, expected %0d", where, hits, model_hits));
      check(records == model_hits + model_list, $sformatf(
            "%s: RECORDS %0d, expected %0d", where, records, model_hits + model_list));
      if (records > ring_size - 1) begin
        check(0, $sformatf("%s: RECORDS %0d past the ring of %0d slots", where, records, ring_size
              ));
        records = ring_size - 1;
      end

      for (int slot = 1; slot <= records; slot++) begin
        int base = SlotBytes * slot;
        int kind = int'(get_bits(ring, base, 0, 8));
        int strand = int'(get_bits(ring, base, 8, 1));
        int index = int'(get_bits(ring, base, 32, 32));
        int rank = int'(get_bits(ring, base, 96, 8));
        int q = int'(get_bits(ring, base, RecordQueryLo, RecordQueryWidth));
        int list_len = uv_model_query_num_list(model, q < num_queries() ? q : 0);
        int k;
        string rec = is_packed ? $sformatf(
            "%s slot %0d query %0d", name, slot, q
        ) : $sformatf(
            "%s slot %0d", name, slot
        );
        if (kind == 1) begin
          k = find_result(index, strand, q);
          if (k < 0 || !result_is_hit(k)) begin
            check(0, $sformatf(
                  "%s: hit record for index %0d strand %0d is not a hit", rec, index, strand));
            continue;
          end
          check(!hit_seen.exists(k), $sformatf(
                "%s: second hit record for index %0d strand %0d", rec, index, strand));
          hit_seen[k] = 1;
          check(rank == 0, $sformatf("%s: hit RANK %0d", rec, rank));
          check_record(ring, base, k, rec);
        end else if (kind == 2) begin
          if (q >= num_queries() || rank >= list_len) begin
            check(0, $sformatf(
                  "%s: list RANK %0d, the list has %0d", rec, rank, q < num_queries() ? list_len : 0
                  ));
            continue;
          end
          check(!rank_seen.exists(TopK * q + rank), $sformatf(
                "%s: second list record of rank %0d", rec, rank));
          rank_seen[TopK*q+rank] = 1;
          k = uv_model_query_list_result(model, q, rank);
          check(index == result_field(k, "index") && strand == result_field(k, "strand"), $sformatf(
                "%s: rank %0d is index %0d strand %0d, expected index %0d strand %0d",
                rec,
                rank,
                index,
                strand,
                result_field(
                    k, "index"
                ),
                result_field(
                    k, "strand"
                )
                ));
          check_record(ring, base, k, rec);
        end else begin
          check(0, $sformatf("%s: record TYPE %0h", rec, kind));
        end
      end

      check(hit_seen.num() == model_hits, $sformatf(
            "%s: %0d distinct hit records, expected %0d", where, hit_seen.num(), model_hits));
      check(rank_seen.num() == model_list, $sformatf(
            "%s: %0d distinct list records, expected %0d", where, rank_seen.num(), model_list));
      if (hit_seen.num() != model_hits) report_missing_hits(hit_seen);
    endfunction

    function void report_missing_hits(int hit_seen[int]);
      int shown = 0;
      for (int k = 0; k < uv_model_num_results(model) && shown < 5; k++) begin
        if (result_is_hit(k) && !hit_seen.exists(k)) begin
          note($sformatf(
               "%s: missing hit index %0d strand %0d score %0d end %0d",
               name,
               result_field(
                   k, "index"
               ),
               result_field(
                   k, "strand"
               ),
               result_field(
                   k, "score"
               ),
               result_field(
                   k, "end"
               )
               ));
          shown++;
        end
      end
    endfunction

    function void check_record(const ref byte unsigned ring[], input int base, input int k,
                               input string rec);
      int index, strand, score, sat, end_col, max_columns, len, is_hit;
      longint exact, addr;
      uv_model_get_result(model, k, index, strand, score, sat, end_col, exact, max_columns, len,
                          addr, is_hit);
      check(get_bits(ring, base, 9, 1) == sat, $sformatf(
            "%s: index %0d strand %0d SAT %0d, expected %0d (exact score %0d)",
            rec,
            index,
            strand,
            get_bits(
                ring, base, 9, 1
            ),
            sat,
            exact
            ));
      check(get_bits(ring, base, 16, 10) == score, $sformatf(
            "%s: index %0d strand %0d SCORE %0d, expected %0d",
            rec,
            index,
            strand,
            get_bits(
                ring, base, 16, 10
            ),
            score
            ));
      check(get_bits(ring, base, 64, 16) == end_col, $sformatf(
            "%s: index %0d strand %0d END %0d, expected %0d",
            rec,
            index,
            strand,
            get_bits(
                ring, base, 64, 16
            ),
            end_col
            ));
      check(get_bits(ring, base, 80, 16) == len, $sformatf(
            "%s: index %0d LEN %0d, expected %0d", rec, index, get_bits(ring, base, 80, 16), len));
      check(get_bits(ring, base, 128, 48) == 48'(addr), $sformatf(
            "%s: index %0d ADDR %0h, expected %0h", rec, index, get_bits(ring, base, 128, 48), addr
            ));
      check(get_bits(ring, base, 192, 32) == tag, $sformatf(
            "%s: index %0d TAG %0h, expected %0h", rec, index, get_bits(ring, base, 192, 32), tag));
      // QUERY (bits 14:12) picked the model result, so only the bits around it are checked here
      check(get_bits(ring, base, 10, 2) == 0 && get_bits(ring, base, 15, 1) == 0 && get_bits(
            ring, base, 26, 6) == 0 && get_bits(ring, base, 104, 24) == 0 && get_bits(
            ring, base, 176, 16) == 0 && get_bits(ring, base, 224, 32) == 0, $sformatf(
            "%s: reserved bits set", rec));
    endfunction

    function int find_result(int index, int strand, int q = 0);
      longint key = result_key(q, index, strand);
      return result_of.exists(key) ? result_of[key] : -1;
    endfunction

    function int num_queries();
      return is_packed ? queries.size() : 1;
    endfunction

    function int query_of(int k);
      return uv_model_result_query(model, k);
    endfunction

    function bit result_is_hit(int k);
      return result_field(k, "hit") != 0;
    endfunction

    function longint result_field(int k, string field);
      int index, strand, score, sat, end_col, max_columns, len, is_hit;
      longint exact, addr;
      uv_model_get_result(model, k, index, strand, score, sat, end_col, exact, max_columns, len,
                          addr, is_hit);
      case (field)
        "index": return index;
        "strand": return strand;
        "score": return score;
        "sat": return sat;
        "end": return end_col;
        "exact": return exact;
        "ties": return max_columns;
        "hit": return is_hit;
        default: return -1;
      endcase
    endfunction
  endclass

endpackage
