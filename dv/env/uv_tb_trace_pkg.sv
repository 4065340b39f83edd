// Transcript record checks against the traceback model, shared by the unit and top benches
package uv_tb_trace_pkg;
  import uv_tb_pkg::*;

  import "DPI-C" function int uv_model_traceback(
    input  int handle,
    input  int k,
    output int score,
    output int limit,
    output int band,
    output int start_row,
    output int start_col,
    output int end_row,
    output int end_col
  );

  localparam int TypeHit = 'h01;
  localparam int TypeList = 'h02;
  localparam int TypeTranscript = 'h03;
  localparam int TypeOps = 'h04;
  localparam int RunsPerRecord = 15;
  localparam int BandMargin = 16;
  localparam int ScoreLimit = 32767;

  typedef bit [255:0] record_t;

  typedef struct {
    int k;
    int slot;
    int ops;
    int records_needed;
    int records_seen;
    int runs_op[$];
    int runs_len[$];
    record_t header;
  } transcript_t;

  // Model fields of one traced pair
  typedef struct {
    int status;
    int score;
    int limit;
    int band;
    int start_row;
    int start_col;
    int end_row;
    int end_col;
  } expected_t;

  function automatic expected_t model_header(uv_job job, int k);
    expected_t x;
    x.status = uv_model_traceback(job.model, k, x.score, x.limit, x.band, x.start_row, x.start_col,
                                  x.end_row, x.end_col);
    return x;
  endfunction

  // Record of one ring slot from a byte image of the ring
  function automatic record_t ring_record(const ref byte unsigned ring[], input int slot);
    record_t record;
    for (int b = 0; b < SlotBytes; b++) record[8*b+:8] = ring[SlotBytes*slot+b];
    return record;
  endfunction

  // Checks the transcript records of one job, given in slot order. Operation
  // records carry no index, so each one is given to the oldest header still
  // short of records.
  class uv_trace_check;
    uv_job job;
    int tb_sel;
    bit traced[int];
    string name;

    // Coverage over every job checked
    static int headers;
    static int bands;
    static int limits;
    static int gapped;
    static int reverse;
    static int op_records;
    static int split_runs;
    static int longest_ops;

    function new(uv_job job, int tb_sel);
      this.job = job;
      this.tb_sel = tb_sel;
      name = job.name;
      if (tb_sel == 1) begin
        for (int k = 0; k < uv_model_num_results(job.model); k++)
        if (job.result_is_hit(k)) traced[k] = 1'b1;
      end else if (tb_sel == 2) begin
        for (int q = 0; q < job.num_queries(); q++)
        for (int rank = 0; rank < uv_model_query_num_list(job.model, q); rank++)
        traced[uv_model_query_list_result(job.model, q, rank)] = 1'b1;
      end
    endfunction

    function int expected_headers();
      return traced.num();
    endfunction

    function void check_records(record_t records[$], int first_slot = 0);
      transcript_t transcripts[$];
      int header_of[int];
      foreach (records[r]) begin
        record_t record = records[r];
        int kind = int'(record[7:0]);
        string where = $sformatf("%s slot %0d", name, first_slot + r);
        if (kind == TypeTranscript) begin
          transcript_t t;
          int index = int'(record[63:32]);
          int strand = int'(record[8]);
          int q = int'(record[RecordQueryLo+:RecordQueryWidth]);
          t.k = job.find_result(index, strand, q);
          t.slot = first_slot + r;
          t.ops = int'(record[159:128]);
          t.records_needed = (t.ops + RunsPerRecord - 1) / RunsPerRecord;
          t.records_seen = 0;
          t.header = record;
          if (t.k < 0 || !traced.exists(t.k)) begin
            check(0, $sformatf(
                  "%s: transcript of query %0d index %0d strand %0d, which is not traced",
                  where,
                  q,
                  index,
                  strand
                  ));
            continue;
          end
          check(!header_of.exists(t.k), $sformatf(
                "%s: second transcript of index %0d strand %0d", where, index, strand));
          header_of[t.k] = transcripts.size();
          transcripts.push_back(t);
        end else if (kind == TypeOps) begin
          int owner = -1;
          int count = int'(record[15:8]);
          foreach (transcripts[h]) begin
            if (transcripts[h].records_seen < transcripts[h].records_needed) begin
              owner = h;
              break;
            end
          end
          op_records++;
          if (owner < 0) begin
            check(0, $sformatf(
                  "%s: operation record with no transcript header waiting for it", where));
            continue;
          end
          begin
            int left = transcripts[owner].ops - RunsPerRecord * transcripts[owner].records_seen;
            int want = left > RunsPerRecord ? RunsPerRecord : left;
            check(count == want, $sformatf(
                  "%s: operation record holds %0d runs, expected %0d of OPS %0d",
                  where,
                  count,
                  want,
                  transcripts[owner].ops
                  ));
          end
          for (int run = 0; run < RunsPerRecord; run++) begin
            bit [15:0] field = record[16+16*run+:16];
            if (run < count) begin
              transcripts[owner].runs_op.push_back(int'(field[15:14]));
              transcripts[owner].runs_len.push_back(int'(field[13:0]));
            end else begin
              check(field == 0, $sformatf("%s: unused run %0d is %h", where, run, field));
            end
          end
          transcripts[owner].records_seen++;
        end else begin
          check(0, $sformatf("%s: TYPE %0h among the transcript records", where, kind));
        end
      end

      foreach (transcripts[h]) check_transcript(transcripts[h]);
      foreach (traced[k]) begin
        if (!header_of.exists(k))
          check(0, $sformatf(
                "%s: no transcript for query %0d index %0d strand %0d",
                name,
                job.query_of(
                    k
                ),
                job.result_field(
                    k, "index"
                ),
                job.result_field(
                    k, "strand"
                )
                ));
      end
    endfunction

    function void check_transcript(transcript_t t);
      record_t r = t.header;
      expected_t x = model_header(job, t.k);
      int index = int'(r[63:32]);
      int strand = int'(r[8]);
      string where = job.is_packed ? $sformatf(
          "%s slot %0d query %0d index %0d strand %0d",
          name,
          t.slot,
          job.query_of(
              t.k
          ),
          index,
          strand
      ) : $sformatf(
          "%s slot %0d index %0d strand %0d", name, t.slot, index, strand
      );
      int rescored;
      int violations;
      bit has_gap;

      headers++;
      check(x.status == 0, $sformatf("%s: the model cannot trace this pair", where));
      check(r[9] == x.band && r[10] == x.limit, $sformatf(
            "%s: BAND %0d LIMIT %0d, expected %0d %0d", where, r[9], r[10], x.band, x.limit));
      check(int'(r[31:16]) == x.score, $sformatf(
            "%s: SCORE %0d, expected %0d", where, r[31:16], x.score));
      check(
          int'(r[79:64]) == x.start_col && int'(r[95:80]) == x.end_col &&
            int'(r[109:96]) == x.start_row && int'(r[125:112]) == x.end_row,
          $sformatf(
          "%s: start (%0d, %0d) end (%0d, %0d), expected (%0d, %0d) and (%0d, %0d)",
          where,
          r[109:96],
          r[79:64],
          r[125:112],
          r[95:80],
          x.start_row,
          x.start_col,
          x.end_row,
          x.end_col
          ));
      check(r[223:192] == job.tag, $sformatf("%s: TAG %h, expected %h", where, r[223:192], job.tag
            ));
      check(
          r[15] == 0 && r[11] == 0 && r[111:110] == 0 && r[127:126] == 0 && r[191:160] == 0 && r[255:224] == 0,
          $sformatf("%s: reserved bits set", where));
      check(t.records_seen == t.records_needed, $sformatf(
            "%s: %0d operation records, expected %0d for OPS %0d",
            where,
            t.records_seen,
            t.records_needed,
            t.ops
            ));
      bands += x.band;
      limits += x.limit;
      reverse += strand;
      if (x.limit || x.band || x.status != 0) begin
        check(t.ops == 0, $sformatf("%s: OPS %0d with BAND or LIMIT set", where, t.ops));
        return;
      end
      check(t.ops >= 1, $sformatf("%s: OPS 0 for a traced pair", where));
      if (t.ops == 0 || t.runs_op.size() != t.ops) return;

      uv_model_clear_runs();
      foreach (t.runs_op[run]) begin
        uv_model_add_run(t.runs_op[run], t.runs_len[run]);
        if (t.runs_op[run] != 0) has_gap = 1'b1;
        if (run > 0 && t.runs_op[run] == t.runs_op[run-1]) split_runs++;
      end
      gapped += has_gap;
      violations = uv_model_rescore(job.model, t.k, x.start_row, x.start_col, x.end_row, x.end_col,
                                    BandMargin, rescored);
      check(violations == 0 && rescored == x.score, $sformatf(
            "%s: transcript of %0d runs rescores to %0d with violations %b, expected %0d",
            where,
            t.ops,
            rescored,
            violations,
            x.score
            ));
      if (t.ops > longest_ops) longest_ops = t.ops;
    endfunction
  endclass

  function automatic string trace_cover();
    return $sformatf(
        "%0d transcripts, %0d band exits, %0d at the limit, %0d gapped, %0d reverse, %0d operation records, longest %0d runs",
        uv_trace_check::headers,
        uv_trace_check::bands,
        uv_trace_check::limits,
        uv_trace_check::gapped,
        uv_trace_check::reverse,
        uv_trace_check::op_records,
        uv_trace_check::longest_ops
    );
  endfunction

endpackage
