// Result ring writer. Records from the hit filter and the traceback engine
// fill consecutive slots from slot 1, and records bound for consecutive slots
// are merged into one write burst of up to eight records. Each record's two
// beats go straight from the sender's output register into the DMA's staging
// RAM, which holds a run until its length is known, and the request follows
// when the run closes. The completion entry goes to slot 0 once every record
// write has its B response.
`include "uv_assert.svh"

module uv_result_writer
  import uv_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  uv_job_cfg_t                   job_cfg_i,
    input  logic                          job_start_i,
    input  logic                          job_stop_i,
    input  logic                          flush_i,
    input  logic                          rec_valid_i,
    output logic                          rec_ready_o,
    input  uv_rec_t                       rec_i,
    input  logic                          tb_rec_valid_i,
    output logic                          tb_rec_ready_o,
    input  logic                          tb_reserve_i,
    input  logic                          tb_fill_i,
    input  uv_rec_t                       tb_rec_i,
    output logic          [RingSizeW-1:0] rec_count_o,
    output logic                          rec_idle_o,
    input  logic                          cmpl_valid_i,
    output logic                          cmpl_ready_o,
    input  uv_cmpl_req_t                  cmpl_i,
    output logic                          cmpl_done_o,
    output logic                          cmpl_err_o,
    output logic                          wr_req_valid_o,
    input  logic                          wr_req_ready_i,
    output uv_dma_req_t                   wr_req_o,
    output logic                          wr_data_valid_o,
    input  logic                          wr_data_ready_i,
    output uv_dma_wdata_t                 wr_data_o,
    input  logic                          wr_resp_valid_i,
    output logic                          wr_resp_ready_o,
    input  uv_dma_wresp_t                 wr_resp_i,
    output uv_unit_err_t                  err_o,
    output logic                          idle_o
);

  localparam int unsigned OutstandingW = $clog2(MaxWritesOutstanding + 1);
  localparam int unsigned RecOffW = $clog2(RecBytes);
  localparam int unsigned SlotAddrW = AddrW - RecOffW;
  localparam int unsigned SlotHighW = SlotAddrW - RingSizeW;
  localparam int unsigned PageSlotW = $clog2(PageBytes / RecBytes);
  localparam int unsigned RunMax = BurstMax / RecBeats;
  localparam int unsigned RunW = $clog2(RunMax);
  localparam int unsigned CodeW = 3;
  localparam int unsigned ErrW = $bits(uv_err_e);

  // An open run closes after this many cycles without a record. Records that
  // come back to back (operation records, several hits of one sequence) are
  // a few cycles apart, and the delay stays small against the write latency.
  localparam int unsigned IdleFlush = 16;
  localparam int unsigned IdleW = $clog2(IdleFlush);

  typedef enum logic [1:0] {
    BeatIdle,
    BeatLow,
    BeatHigh
  } beat_e;

  typedef enum logic [1:0] {
    CmplNone,
    CmplSend,
    CmplWait
  } cmpl_e;

  typedef enum logic {
    SrcFilter,
    SrcEngine
  } rec_src_e;

  beat_e                           beat_q;
  beat_e                           beat_d;
  cmpl_e                           cmpl_q;
  cmpl_e                           cmpl_d;
  uv_err_e                         cmpl_code_q;
  logic         [   RingSizeW-1:0] written_q;
  logic         [   RingSizeW-1:0] reserved_q;
  logic                            held_q;
  logic                            fill_q;
  logic         [   RingSizeW-1:0] hit_count_q;
  logic         [OutstandingW-1:0] outstanding_q;
  logic                            err_sent_q;
  logic                            err_valid_q;
  logic                            err_overflow_q;
  logic                            cmpl_done_q;
  logic                            cmpl_err_q;

  // Run of records staged in the DMA, and its request
  logic                            run_open_q;
  logic         [   RingSizeW-1:0] run_first_q;
  logic         [        RunW-1:0] run_last_q;
  logic                            sealed_q;
  logic                            flush_q;
  logic         [       IdleW-1:0] idle_q;
  logic                            req_q;

  logic         [   RingSizeW-1:0] next_slot;
  logic                            ring_full;
  logic                            offer;
  logic         [             1:0] tb_flags;
  logic                            reserve;
  logic                            fill;
  logic                            fits;
  logic                            joinable;
  logic                            rec_join;
  logic                            rec_new;
  logic                            rec_fill;
  logic                            rec_begin;
  logic                            rec_reserve;
  logic                            rec_drop;
  logic                            rec_written;
  logic                            cmpl_begin;
  logic                            cmpl_pushed;
  logic                            page_last;
  logic                            idle_done;
  logic                            run_close;
  logic                            data_take;
  logic                            req_take;
  logic                            resp_take;
  logic                            cmpl_take;
  logic                            cmpl_resp;
  logic                            report_overflow;
  logic                            report_bus;
  uv_cmpl_rec_t                    cmpl_rec;
  uv_rec_type_e                    rec_type;

  // Records of the hit filter and of the traceback engine. The engine starts
  // only after the list is written, so the two never offer a record together.
  logic                            any_rec_valid;
  rec_src_e                        rec_src;
  logic                            any_rec_ready;

  assign any_rec_valid = rec_valid_i || tb_rec_valid_i;
  assign rec_src = tb_rec_valid_i ? SrcEngine : SrcFilter;
  assign rec_ready_o = any_rec_ready && !tb_rec_valid_i;
  assign tb_rec_ready_o = any_rec_ready && tb_rec_valid_i;

  assign rec_type = uv_rec_type_e'((rec_src == SrcEngine) ? tb_rec_i[7:0] : rec_i[7:0]);

  // Ring occupancy. The count holds the slots taken so far, and the next
  // record takes the slot after them.
  assign next_slot = written_q + 1'b1;
  assign ring_full = (next_slot >= job_cfg_i.ring_size);

  // A record is looked at only while no request waits, and the slot count
  // restarts with job_start, so records wait for it
  assign offer = (beat_q == BeatIdle) && !req_q && (cmpl_q == CmplNone) && any_rec_valid &&
      !job_start_i && !job_stop_i;
  assign tb_flags = {tb_reserve_i, tb_fill_i};
  assign reserve = tb_rec_valid_i && tb_reserve_i;
  assign fill = tb_rec_valid_i && tb_fill_i;

  // A reservation takes the next slot and writes nothing. The header that
  // fills it fits as long as the slot is held, even in a full ring. A fill
  // whose reservation was dropped is dropped as well.
  assign fits = fill ? held_q : !ring_full;

  // A plain record joins the open run unless the run is sealed, flushed or
  // closing for the completion entry.
  // Every other record, reservations and drops included, waits until the
  // open run has closed, so a reserved slot always ends a run.
  assign joinable = run_open_q && !sealed_q && !flush_q && !cmpl_valid_i;
  assign rec_join = offer && !reserve && !fill && fits && joinable;
  assign rec_new = offer && !reserve && !fill && fits && !run_open_q;
  assign rec_fill = offer && fill && fits && !run_open_q;
  assign rec_reserve = offer && reserve && fits && !run_open_q;
  assign rec_drop = offer && !fits && !run_open_q;
  assign rec_begin = rec_join || rec_new || rec_fill;

  assign data_take = wr_data_valid_o && wr_data_ready_i;
  assign req_take = wr_req_valid_o && wr_req_ready_i;
  assign resp_take = wr_resp_valid_i && wr_resp_ready_o;
  assign cmpl_take = cmpl_valid_i && cmpl_ready_o;
  assign cmpl_resp = resp_take && (cmpl_q == CmplWait);
  assign rec_written = (beat_q == BeatHigh) && data_take && (cmpl_q == CmplNone);
  assign cmpl_begin = (beat_q == BeatIdle) && !req_q && (cmpl_q == CmplSend);
  assign cmpl_pushed = (beat_q == BeatHigh) && data_take && (cmpl_q == CmplSend);

  // Last slot of a 4 KB page. The ring base is 32-byte aligned, so the slot's
  // page offset is the low slot bits of the base plus those of the slot.
  assign page_last = &(job_cfg_i.ring_base[RecOffW+:PageSlotW] + next_slot[PageSlotW-1:0]);

  // Run closing. A run closes between records: when it is sealed (eight
  // records, a page end or a header fill), when the ring is full, after
  // IdleFlush quiet cycles, on a flush, a completion request or job stop, or
  // when a record that cannot join comes.
  assign idle_done = (idle_q == IdleW'(IdleFlush - 1)) && !any_rec_valid;
  assign run_close = run_open_q && (beat_q == BeatIdle) &&
      (sealed_q || flush_q || ring_full || idle_done || job_stop_i || cmpl_valid_i ||
       (offer && !rec_join));

  // Beat sequencing, shared by records and the completion entry
  always_comb begin
    beat_d = beat_q;
    unique case (beat_q)
      BeatIdle: begin
        if (rec_begin || cmpl_begin) begin
          beat_d = data_take ? BeatHigh : BeatLow;
        end
      end
      BeatLow: begin
        if (data_take) begin
          beat_d = BeatHigh;
        end
      end
      BeatHigh: begin
        if (data_take) begin
          beat_d = BeatIdle;
        end
      end
      default: beat_d = BeatIdle;
    endcase
  end

  // Completion sequencing
  always_comb begin
    cmpl_d = cmpl_q;
    unique case (cmpl_q)
      CmplNone: begin
        if (cmpl_take) begin
          cmpl_d = CmplSend;
        end
      end
      CmplSend: begin
        if (req_take) begin
          cmpl_d = CmplWait;
        end
      end
      CmplWait: begin
        if (resp_take) begin
          cmpl_d = CmplNone;
        end
      end
      default: cmpl_d = CmplNone;
    endcase
  end

  // Write client outputs. The beats of a record that has begun always go out,
  // also under job stop, and the open run then closes with its request,
  // because the DMA pairs staged beats with requests in order. What such a
  // run writes under job stop does not matter.
  assign wr_data_valid_o = (beat_q != BeatIdle) || rec_begin || cmpl_begin;
  // Beat data, an AND-OR over the two halves of the three sources
  logic    beat_high;
  logic    from_cmpl;
  logic    from_engine;
  logic    from_filter;
  uv_rec_t cmpl_data;

  assign beat_high = (beat_q == BeatHigh);
  assign from_cmpl = (cmpl_q != CmplNone);
  assign from_engine = !from_cmpl && (rec_src == SrcEngine);
  assign from_filter = !from_cmpl && (rec_src == SrcFilter);
  assign cmpl_data = uv_rec_t'(cmpl_rec);

  assign wr_data_o.data = ({DataW{from_filter && !beat_high}} & rec_i[DataW-1:0])
                        | ({DataW{from_filter && beat_high}} & rec_i[RecW-1:DataW])
                        | ({DataW{from_engine && !beat_high}} & tb_rec_i[DataW-1:0])
                        | ({DataW{from_engine && beat_high}} & tb_rec_i[RecW-1:DataW])
                        | ({DataW{from_cmpl && !beat_high}} & cmpl_data[DataW-1:0])
                        | ({DataW{from_cmpl && beat_high}} & cmpl_data[RecW-1:DataW]);

  // A run's length is known only when it closes, after its beats are staged,
  // so the beats carry no last flag (the DMA's late-length clients)
  assign wr_data_o.last = 1'b0;

  // Address of the run's first slot: the ring base plus the slot, with the
  // carry of the low bits into the high ones. The ring base holds still for
  // the whole job.
  logic [  RingSizeW:0] slot_low_sum;
  logic [SlotAddrW-1:0] slot_addr;

  assign slot_low_sum = {1'b0, job_cfg_i.ring_base[RecOffW+:RingSizeW]} + {1'b0, run_first_q};
  assign slot_addr = {
    job_cfg_i.ring_base[AddrW-1-:SlotHighW] + SlotHighW'(slot_low_sum[RingSizeW]),
    slot_low_sum[RingSizeW-1:0]
  };

  assign wr_req_valid_o = req_q;
  assign wr_req_o.addr = from_cmpl ? job_cfg_i.ring_base : {slot_addr, RecOffW'(0)};
  assign wr_req_o.len = from_cmpl ? BurstLenW'(RecBeats - 1) : {run_last_q, 1'b1};

  assign wr_resp_ready_o = 1'b1;

  // Records are taken after their last beat, dropped when the ring is full,
  // and taken at once under job stop. A reservation is taken at once.
  assign any_rec_ready = job_stop_i || rec_drop || rec_written || rec_reserve;

  // Completion entry
  always_comb begin
    cmpl_rec = '0;
    cmpl_rec.rec_type = REC_COMPLETION;
    cmpl_rec.code = cmpl_code_q;
    cmpl_rec.queue = job_cfg_i.queue;
    cmpl_rec.tag = job_cfg_i.tag;
    cmpl_rec.desc_index = job_cfg_i.desc_index;
    if (cmpl_code_q == ERR_NONE) begin
      cmpl_rec.rec_count = 32'(written_q);
      cmpl_rec.hit_count = 32'(hit_count_q);
    end
  end

  // An error reported in this cycle must stop the job before it can commit
  assign cmpl_ready_o = (beat_q == BeatIdle) && (cmpl_q == CmplNone) && !run_open_q && !req_q &&
      (outstanding_q == '0) && !any_rec_valid && !job_stop_i && !err_valid_q;

  // Errors, the first one per job
  assign report_overflow = rec_drop && !err_sent_q;
  assign report_bus = resp_take && wr_resp_i.err && (cmpl_q != CmplWait) && !err_sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q         <= BeatIdle;
      cmpl_q         <= CmplNone;
      cmpl_code_q    <= ERR_NONE;
      written_q      <= '0;
      reserved_q     <= '0;
      held_q         <= 1'b0;
      fill_q         <= 1'b0;
      hit_count_q    <= '0;
      outstanding_q  <= '0;
      err_sent_q     <= 1'b0;
      err_valid_q    <= 1'b0;
      err_overflow_q <= 1'b0;
      cmpl_done_q    <= 1'b0;
      cmpl_err_q     <= 1'b0;
      run_open_q     <= 1'b0;
      run_first_q    <= '0;
      run_last_q     <= '0;
      sealed_q       <= 1'b0;
      flush_q        <= 1'b0;
      idle_q         <= '0;
      req_q          <= 1'b0;
    end else begin
      beat_q <= beat_d;
      cmpl_q <= cmpl_d;

      // Every code is below 8, so only its low bits are kept
      if (cmpl_take) begin
        cmpl_code_q <= uv_err_e'(ErrW'(cmpl_i.code[CodeW-1:0]));
      end

      // Slot and hit counts
      if (job_start_i) begin
        written_q   <= '0;
        hit_count_q <= '0;
      end else begin
        if (rec_reserve || (rec_written && !fill_q)) begin
          written_q <= next_slot;
        end
        if (rec_written && (rec_type == REC_HIT)) begin
          hit_count_q <= hit_count_q + 1'b1;
        end
      end

      // Reserved slot, and whether the record in flight fills it
      if (rec_reserve) begin
        reserved_q <= next_slot;
      end
      if (job_start_i) begin
        held_q <= 1'b0;
      end else if (rec_reserve) begin
        held_q <= 1'b1;
      end else if (rec_written && fill_q) begin
        held_q <= 1'b0;
      end
      if (beat_q == BeatIdle) begin
        fill_q <= rec_fill;
      end

      // Open run. A header fill is a run of its own.
      if (rec_new || rec_fill) begin
        run_open_q  <= 1'b1;
        run_first_q <= rec_fill ? reserved_q : next_slot;
        run_last_q  <= '0;
        sealed_q    <= 1'b0;
      end else if (run_close) begin
        run_open_q <= 1'b0;
      end else if (rec_join) begin
        run_last_q <= run_last_q + 1'b1;
      end
      if (rec_written) begin
        sealed_q <= fill_q || (run_last_q == RunW'(RunMax - 1)) || page_last;
      end
      if (run_close) begin
        flush_q <= 1'b0;
      end else if (flush_i && run_open_q) begin
        flush_q <= 1'b1;
      end
      if (!run_open_q || (beat_q != BeatIdle) || any_rec_valid) begin
        idle_q <= '0;
      end else begin
        idle_q <= idle_q + 1'b1;
      end

      // Request of a closed run or of the completion entry
      if (run_close || cmpl_pushed) begin
        req_q <= 1'b1;
      end else if (req_take) begin
        req_q <= 1'b0;
      end

      // Writes in flight
      if (req_take && !resp_take) begin
        outstanding_q <= outstanding_q + 1'b1;
      end else if (resp_take && !req_take) begin
        outstanding_q <= outstanding_q - 1'b1;
      end

      if (job_start_i) begin
        err_sent_q <= 1'b0;
      end else if (report_overflow || report_bus) begin
        err_sent_q <= 1'b1;
      end
      err_valid_q    <= report_overflow || report_bus;
      err_overflow_q <= report_overflow;

      cmpl_done_q  <= cmpl_resp;
      cmpl_err_q   <= cmpl_resp && wr_resp_i.err;
    end
  end

  assign cmpl_done_o = cmpl_done_q;
  assign cmpl_err_o = cmpl_err_q;
  assign err_o.valid = err_valid_q;
  assign err_o.code = err_overflow_q ? ERR_RING_OVERFLOW : ERR_BUS;
  assign err_o.client = CLIENT_RESULT;
  assign rec_idle_o = (beat_q == BeatIdle) && !run_open_q && !req_q && (outstanding_q == '0);
  assign idle_o = rec_idle_o && (cmpl_q == CmplNone);
  assign rec_count_o = written_q;

  logic unused;
  assign unused = ^{job_cfg_i};

`ifndef SYNTHESIS
  // Beats staged since the last request, which the next request must cover
  // exactly, since the DMA takes a late-length client's oldest beats
  int unsigned staged_beats;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_beats <= 0;
    end else if (req_take) begin
      `UV_ASSERT_I(ReqCoversStaged, staged_beats == int'(wr_req_o.len) + 1)
      staged_beats <= 0;
    end else if (data_take) begin
      staged_beats <= staged_beats + 1;
    end
  end
`endif

  // Handshakes. A job stop may withdraw a record or a completion request that
  // is still waiting. The beats of a record that has begun stay put until taken.
  `UV_ASSERT_HANDSHAKE_STOP(RecHandshake, rec_valid_i, rec_ready_o, rec_i, job_stop_i)
  `UV_ASSERT_HANDSHAKE_STOP(TbRecHandshake, tb_rec_valid_i, tb_rec_ready_o, {tb_rec_i, tb_flags},
                            job_stop_i)
  `UV_ASSERT_MUTEX(RecSourcesApart, rec_valid_i, tb_rec_valid_i)

  // One reservation at a time, and a fill only into a held slot unless the
  // job has already failed. No job commits with a slot still held.
  `UV_ASSERT_MUTEX(ReserveOrFill, reserve, fill)
  `UV_ASSERT(ReserveAlone, offer && reserve |-> !held_q)
  `UV_ASSERT(FillHeld, offer && fill |-> held_q || err_sent_q)
  `UV_ASSERT(NoCommitWhileHeld, cmpl_take && (cmpl_i.code == ERR_NONE) |-> !held_q)
  `UV_ASSERT_HANDSHAKE_STOP(CmplHandshake, cmpl_valid_i, cmpl_ready_o, cmpl_i, job_stop_i)
  `UV_ASSERT_HANDSHAKE(WrReqHandshake, wr_req_valid_o, wr_req_ready_i, wr_req_o)
  `UV_ASSERT_HANDSHAKE(WrDataHandshake, wr_data_valid_o, wr_data_ready_i, wr_data_o)

  // Runs: consecutive slots of one page and of the ring, at most eight
  // records, closed only between records, and no record while a request waits
  `UV_ASSERT(JoinNextSlot, rec_join |-> next_slot == run_first_q + RingSizeW'(run_last_q) + 1'b1)
  `UV_ASSERT(JoinRoom, rec_join |-> run_last_q != RunW'(RunMax - 1))
  `UV_ASSERT(JoinSamePage,
             rec_join |-> |(job_cfg_i.ring_base[RecOffW+:PageSlotW] + next_slot[PageSlotW-1:0]))
  `UV_ASSERT(RunInRing,
             req_q && !from_cmpl |-> run_first_q + RingSizeW'(run_last_q) < job_cfg_i.ring_size)
  `UV_ASSERT(RunFromSlotOne, run_open_q |-> run_first_q != '0)
  `UV_ASSERT(RunOrRequest, !(run_open_q && req_q))
  `UV_ASSERT(NoBeginWhileRequest, req_q |-> !rec_begin && !cmpl_begin)
  `UV_ASSERT(CloseBetweenRecords, run_close |-> !rec_begin)
  `UV_ASSERT(FillRunAlone, run_open_q && fill_q |-> run_last_q == '0)

  // Writes in flight and slot counter
  `UV_ASSERT(OutstandingBound, outstanding_q <= OutstandingW'(MaxWritesOutstanding))
  `UV_ASSERT(RespExpected, wr_resp_valid_i |-> (outstanding_q != '0))
  `UV_ASSERT(CmplRespAlone, wr_resp_valid_i && (cmpl_q == CmplWait) |-> (outstanding_q == 1))
  `UV_ASSERT(NextSlotNonZero, next_slot != '0)
  `UV_ASSERT(SlotInRing,
             (rec_written && !fill_q) || rec_reserve |-> (next_slot < job_cfg_i.ring_size))
  `UV_ASSERT(FillReserved, rec_written && fill_q |-> held_q && (reserved_q <= written_q))
  `UV_ASSERT(CmplCodeFits, cmpl_take |-> cmpl_i.code < ErrW'(1 << CodeW))
  `UV_ASSERT(StartWhenIdle, job_start_i |-> idle_o)
  `UV_ASSERT(NoRecordDuringCompletion, (cmpl_q != CmplNone) |-> !rec_written && !run_open_q)
  `UV_ASSERT_KNOWN(ControlKnown, {wr_req_valid_o, wr_data_valid_o, rec_ready_o, cmpl_ready_o,
                                  cmpl_done_o, err_o.valid, idle_o})

endmodule
