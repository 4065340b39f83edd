// Result ring writer. Each record from the hit filter or the traceback engine
// becomes a two-beat write burst to the next ring slot from slot 1, with many
// bursts in flight, and the completion entry goes to slot 0 once every record
// write has its B response. The beats are taken straight from the sender's
// output register, which holds the record until we accept it after its second
// beat, so the writer keeps no record data of its own. The traceback engine
// can also reserve the next slot and fill it later with a transcript header.
`include "uv_assert.svh"

module uv_result_writer
  import uv_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  uv_job_cfg_t                   job_cfg_i,
    input  logic                          job_start_i,
    input  logic                          job_stop_i,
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
  localparam int unsigned CodeW = 3;
  localparam int unsigned ErrW = $bits(uv_err_e);

  typedef enum logic [1:0] {
    BurstIdle,
    BurstLow,
    BurstHigh,
    BurstRequest
  } burst_e;

  typedef enum logic [1:0] {
    CmplNone,
    CmplSend,
    CmplWait
  } cmpl_e;

  typedef enum logic {
    SrcFilter,
    SrcEngine
  } rec_src_e;

  burst_e                          burst_q;
  burst_e                          burst_d;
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

  logic         [   RingSizeW-1:0] next_slot;
  logic                            ring_full;
  logic                            offer;
  logic         [             1:0] tb_flags;
  logic                            reserve;
  logic                            fill;
  logic                            fits;
  logic                            rec_reserve;
  logic                            rec_start;
  logic                            rec_drop;
  logic                            rec_written;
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

  // A record starts its burst unless the job is stopping or the ring is full.
  // The slot count restarts with job_start, so records wait for it.
  assign offer = (burst_q == BurstIdle) && (cmpl_q == CmplNone) && any_rec_valid &&
      !job_start_i && !job_stop_i;
  assign tb_flags = {tb_reserve_i, tb_fill_i};
  assign reserve = tb_rec_valid_i && tb_reserve_i;
  assign fill = tb_rec_valid_i && tb_fill_i;

  // A reservation takes the next slot and writes nothing. The header that
  // fills it fits as long as the slot is held, even in a full ring. A fill
  // whose reservation was dropped is dropped as well.
  assign fits = fill ? held_q : !ring_full;
  assign rec_reserve = offer && reserve && fits;
  assign rec_start = offer && !reserve && fits;
  assign rec_drop = offer && !fits;

  assign data_take = wr_data_valid_o && wr_data_ready_i;
  assign req_take = wr_req_valid_o && wr_req_ready_i;
  assign resp_take = wr_resp_valid_i && wr_resp_ready_o;
  assign cmpl_take = cmpl_valid_i && cmpl_ready_o;
  assign cmpl_resp = resp_take && (cmpl_q == CmplWait);
  assign rec_written = (burst_q == BurstHigh) && data_take && (cmpl_q == CmplNone);

  // Burst sequencing
  always_comb begin
    burst_d = burst_q;
    unique case (burst_q)
      BurstIdle: begin
        if (cmpl_q == CmplSend || rec_start) begin
          burst_d = data_take ? BurstHigh : BurstLow;
        end
      end
      BurstLow: begin
        if (data_take) begin
          burst_d = BurstHigh;
        end
      end
      BurstHigh: begin
        if (data_take) begin
          burst_d = BurstRequest;
        end
      end
      BurstRequest: begin
        if (req_take) begin
          burst_d = BurstIdle;
        end
      end
      default: burst_d = BurstIdle;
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
        if (burst_q == BurstRequest && req_take) begin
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

  // Write client outputs. A burst whose first beat was offered always runs to
  // its request, also under job stop, because the DMA pairs staged beats with
  // requests in order. What such a burst writes under job stop does not matter.
  assign wr_data_valid_o = (burst_q == BurstLow) || (burst_q == BurstHigh) ||
      ((burst_q == BurstIdle) && (cmpl_q == CmplSend || rec_start));
  // Beat data, an AND-OR over the two halves of the three sources
  logic    beat_high;
  logic    from_cmpl;
  logic    from_engine;
  logic    from_filter;
  uv_rec_t cmpl_data;

  assign beat_high = (burst_q == BurstHigh);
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
  assign wr_data_o.last = beat_high;

  // Address of the record's slot: the ring base plus the slot, with the carry
  // of the low bits into the high ones. The request goes out after the last
  // beat, when the count already includes the record. The ring base holds
  // still for the whole job.
  logic [RingSizeW-1:0] target;
  logic [  RingSizeW:0] slot_low_sum;
  logic [SlotAddrW-1:0] slot_addr;

  assign target = fill_q ? reserved_q : written_q;
  assign slot_low_sum = {1'b0, job_cfg_i.ring_base[RecOffW+:RingSizeW]} + {1'b0, target};
  assign slot_addr = {
    job_cfg_i.ring_base[AddrW-1-:SlotHighW] + SlotHighW'(slot_low_sum[RingSizeW]),
    slot_low_sum[RingSizeW-1:0]
  };

  assign wr_req_valid_o = (burst_q == BurstRequest);
  assign wr_req_o.addr = (cmpl_q != CmplNone) ? job_cfg_i.ring_base : {slot_addr, RecOffW'(0)};
  assign wr_req_o.len = BurstLenW'(RecBeats - 1);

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
  assign cmpl_ready_o = (burst_q == BurstIdle) && (cmpl_q == CmplNone) &&
      (outstanding_q == '0) && !any_rec_valid && !job_stop_i && !err_valid_q;

  // Errors, the first one per job
  assign report_overflow = rec_drop && !err_sent_q;
  assign report_bus = resp_take && wr_resp_i.err && (cmpl_q != CmplWait) && !err_sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_q        <= BurstIdle;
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
    end else begin
      burst_q <= burst_d;
      cmpl_q  <= cmpl_d;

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

      // Reserved slot, and whether the burst fills it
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
      if (burst_q == BurstIdle) begin
        fill_q <= (cmpl_q == CmplNone) && fill;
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
  assign idle_o = (burst_q == BurstIdle) && (cmpl_q == CmplNone) && (outstanding_q == '0);
  assign rec_count_o = written_q;
  assign rec_idle_o = (burst_q == BurstIdle) && (outstanding_q == '0);

  logic unused;
  assign unused = ^{job_cfg_i};

  // Handshakes. A job stop may withdraw a record or a completion request that
  // is still waiting. The beats of a burst that has begun stay put until taken.
  `UV_ASSERT(RecHeld, rec_valid_i && !rec_ready_o |=> rec_valid_i || job_stop_i)
  `UV_ASSERT(RecStable, rec_valid_i && !rec_ready_o |=> $stable(rec_i) || job_stop_i)
  `UV_ASSERT(TbRecHeld, tb_rec_valid_i && !tb_rec_ready_o |=> tb_rec_valid_i || job_stop_i)
  `UV_ASSERT(TbRecStable, tb_rec_valid_i && !tb_rec_ready_o |=> $stable(tb_rec_i) || job_stop_i)
  `UV_ASSERT(TbFlagsStable, tb_rec_valid_i && !tb_rec_ready_o |=> $stable(tb_flags) || job_stop_i)
  `UV_ASSERT_MUTEX(RecSourcesApart, rec_valid_i, tb_rec_valid_i)

  // One reservation at a time, and a fill only into a held slot unless the
  // job has already failed. No job commits with a slot still held.
  `UV_ASSERT_MUTEX(ReserveOrFill, reserve, fill)
  `UV_ASSERT(ReserveAlone, offer && reserve |-> !held_q)
  `UV_ASSERT(FillHeld, offer && fill |-> held_q || err_sent_q)
  `UV_ASSERT(NoCommitWhileHeld, cmpl_take && (cmpl_i.code == ERR_NONE) |-> !held_q)
  `UV_ASSERT(CmplHeld, cmpl_valid_i && !cmpl_ready_o |=> cmpl_valid_i || job_stop_i)
  `UV_ASSERT(CmplStable, cmpl_valid_i && !cmpl_ready_o |=> $stable(cmpl_i) || job_stop_i)
  `UV_ASSERT_HANDSHAKE(WrReqHandshake, wr_req_valid_o, wr_req_ready_i, wr_req_o)
  `UV_ASSERT_HANDSHAKE(WrDataHandshake, wr_data_valid_o, wr_data_ready_i, wr_data_o)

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
  `UV_ASSERT(NoRecordDuringCompletion, (cmpl_q != CmplNone) |-> !rec_written)
  `UV_ASSERT_KNOWN(ControlKnown, {wr_req_valid_o, wr_data_valid_o, rec_ready_o, cmpl_ready_o,
                                  cmpl_done_o, err_o.valid, idle_o})

endmodule
