// Zeroization engine of the key store and the handshakes of the requests that wait beside it.
module srg_keystore_engine
  import srg_pkg::*;
  import srg_keystore_pkg::*;
#(
    parameter srg_cfg_t CFG = SRG_DEFAULT_CFG,
    parameter type key_rsp_t = srg_pkg::key_rsp_t,
    parameter type key_zero_req_t = srg_pkg::key_zero_req_t,
    parameter type key_zero_rsp_t = srg_pkg::key_zero_rsp_t
) (
    input logic         clk_i,
    input logic         rst_ni,
    input frame_phase_t phase_i,

    // requests from KEY_ZEROIZE jobs and from owner changes
    input  key_zero_req_t job_zero_req_i,
    output logic          job_zero_ready_o,
    output key_zero_rsp_t job_zero_rsp_o,
    input  key_zero_req_t owner_zero_req_i,
    output logic          owner_zero_ready_o,
    output key_zero_rsp_t owner_zero_rsp_o,
    output logic          accept_owner_o,

    // the owner change's record, from its search
    input logic     owner_mark_i,    // the search has ended for the waiting owner change
    input logic     mark_holds_i,    // the record found still holds the slot
    input logic     owner_marked_i,
    input logic     owner_has_i,     // a record holds the owner change's slot
    input slot_id_t owner_record_i,

    // record state at the slots the engine names
    input logic record_free_at_i,  // the engine's record
    input logic owner_record_free_i,
    input logic owner_record_pending_i,  // a KEY_ZEROIZE claimed it
    input logic mark_free_at_i,  // the marked header, also unclaimed
    input logic job_first_free_i,
    input logic job_first_claimed_i,
    input logic [CFG.num_key_slots-1:0] quiet_i,
    input logic [CFG.num_key_slots-1:0] writing_i,

    // accesses on the shared phase
    output logic                       engine_active_o,
    output logic                       engine_issue_o,
    output logic                       engine_write_o,
    output part_id_t                   engine_part_o,
    output slot_id_t                   engine_slot_o,
    output logic     [SLOT_WORD_W-1:0] engine_word_o,
    output logic                       engine_fail_o,
    input  key_rsp_t                   response_i,
    input  logic                       response_engine_i,
    input  logic                       engine_in_flight_i,

    // record table updates and the engine's record
    output logic engine_running_o,  // a request has been taken
    output logic engine_holds_o,  // the engine has taken a record
    output slot_id_t record_o,
    output logic [CFG.num_key_slots-1:0] engine_here_o,
    output slot_id_t zero_first_o,
    output key_length_t zero_length_o,
    output logic zero_taken_o,  // a job's claim passes to the engine
    output logic find_clears_o,  // the record's valid bit clears
    output logic write_clears_o  // the first write of a slot
);

  localparam int unsigned NUM_SLOTS = CFG.num_key_slots;
  localparam int unsigned SLOT_COUNT_W = SLOT_ID_W + 1;

  typedef enum logic [2:0] {
    ZERO_IDLE,
    ZERO_SEEK,
    ZERO_FIND,
    ZERO_WAIT,
    ZERO_WRITE,
    ZERO_READ,
    ZERO_DRAIN,
    ZERO_DONE
  } zero_state_e;

  // ENGINE STATE
  zero_state_e                   state_q;
  logic                          from_owner_q;  // the request came from an owner change
  part_id_t                      zero_part_q;
  slot_id_t                      zero_first_q;
  key_length_t                   zero_length_q;
  slot_id_t                      record_q;  // header slot whose use count gates the writes
  logic                          has_record_q;
  key_length_t                   offset_q;
  logic        [SLOT_WORD_W-1:0] word_q;
  logic                          refused_q;
  logic                          mismatch_q;

  logic                          record_free;
  logic                          engine_active;
  logic                          engine_issue;
  logic                          engine_last;
  slot_id_t                      engine_slot;

  assign record_free = !has_record_q || record_free_at_i;
  assign engine_active = (state_q == ZERO_WRITE) || (state_q == ZERO_READ);
  assign engine_issue = engine_active && (phase_i == FRAME_SHARED_PHASE) && !refused_q;
  assign engine_last = (word_q == SLOT_WORD_W'(SLOT_WORDS - 1)) && (offset_q == zero_length_q - 1);
  assign engine_slot = zero_first_q + slot_id_t'(offset_q);

  // WAITING REQUESTS
  // Waiting requests sit beside the engine, and it takes one only once its record is free, the
  // owner change first. A job request that is not taken may be withdrawn for another. An owner
  // change waits for a KEY_ZEROIZE that has claimed its record, because once the slot has moved
  // that zeroization would be refused at the slot and leave the rest of the record unwritten.
  // The free state of both requests is taken from the cycle before, to keep the record
  // multiplexers out of the handshake. A marked record and a record that a KEY_ZEROIZE has claimed
  // only become freer, because new users and writers are refused on them and a context claims
  // only a held record, so a request found free in the cycle before is still free.
  logic                 owner_free;
  logic                 mark_free;  // the record the mark finds is free
  logic                 owner_free_q;  // the marked record was free in the cycle before
  logic                 job_free;
  logic [NUM_SLOTS-1:0] free_q;  // no user counted or granted and no writer, in the cycle before
  logic                 accept_owner;
  logic                 accept_job;
  logic                 range_bad;
  logic                 zero_done;

  assign owner_free = !owner_has_i || (owner_record_free_i && !owner_record_pending_i);
  assign mark_free = !mark_holds_i || mark_free_at_i;
  assign job_free = job_first_free_i;
  assign owner_zero_ready_o = rst_ni && (state_q == ZERO_IDLE) && owner_marked_i && owner_free_q;
  assign job_zero_ready_o = rst_ni && (state_q == ZERO_IDLE) && !(owner_marked_i && owner_free_q)
      && free_q[job_zero_req_i.first];
  assign accept_owner = owner_zero_req_i.valid && owner_zero_ready_o;
  assign accept_job = job_zero_req_i.valid && job_zero_ready_o;
  assign range_bad = ({1'b0, zero_first_q} + SLOT_COUNT_W'(zero_length_q) > SLOT_COUNT_W'(NUM_SLOTS))
      || (zero_length_q == '0);
  assign zero_done = (state_q == ZERO_DONE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_free_q <= 1'b0;
      free_q       <= '0;
    end else begin
      owner_free_q <= !accept_owner && ((owner_marked_i && owner_free) || (owner_mark_i && mark_free));
      free_q <= quiet_i & ~writing_i;
    end
  end

  // ENGINE
  // verilator lint_off UNUSEDSIGNAL
  // The engine's responses are known from response_engine_i, not from their valid bit.
  key_rsp_t response_q;  // the access unit's response register
  // verilator lint_on UNUSEDSIGNAL

  assign response_q = response_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ZERO_IDLE;
      from_owner_q <= 1'b0;
      zero_part_q <= '0;
      zero_first_q <= '0;
      zero_length_q <= '0;
      record_q <= '0;
      has_record_q <= 1'b0;
      offset_q <= '0;
      word_q <= '0;
      refused_q <= 1'b0;
      mismatch_q <= 1'b0;
    end else begin
      unique case (state_q)
        ZERO_IDLE: begin
          if (accept_owner || accept_job) begin
            from_owner_q <= accept_owner;
            zero_part_q <= accept_owner ? owner_zero_req_i.part : job_zero_req_i.part;
            zero_first_q <= accept_owner ? owner_zero_req_i.first : job_zero_req_i.first;
            zero_length_q <= accept_owner ? owner_zero_req_i.length : job_zero_req_i.length;
            offset_q <= '0;
            word_q <= '0;
            refused_q <= 1'b0;
            mismatch_q <= 1'b0;
            record_q <= accept_owner ? owner_record_i : job_zero_req_i.first;
            has_record_q <= accept_owner ? owner_has_i : job_first_claimed_i;
            state_q <= ZERO_SEEK;
          end
        end

        ZERO_SEEK: begin
          state_q <= ZERO_FIND;
        end

        ZERO_FIND: begin
          if (range_bad) begin
            refused_q <= 1'b1;
            state_q   <= ZERO_DONE;
          end else begin
            state_q <= ZERO_WAIT;
          end
        end

        ZERO_WAIT: begin
          if (record_free) begin
            state_q <= ZERO_WRITE;
          end
        end

        ZERO_WRITE, ZERO_READ: begin
          if (engine_issue) begin
            word_q <= word_q + 1'b1;
            if (word_q == SLOT_WORD_W'(SLOT_WORDS - 1)) begin
              offset_q <= offset_q + 1'b1;
            end
            if (engine_last) begin
              offset_q <= '0;
              word_q   <= '0;
              state_q  <= (state_q == ZERO_WRITE) ? ZERO_READ : ZERO_DRAIN;
            end
          end else if (refused_q) begin
            state_q <= ZERO_DONE;
          end
          if (response_engine_i) begin
            refused_q  <= refused_q || response_q.error;
            mismatch_q <= mismatch_q || (response_q.rdata != '0);
          end
        end

        // The engine ends once none of its reads is left in the pipeline, so it does not rely
        // on the frame spacing its reads further apart than the RAM latency.
        ZERO_DRAIN: begin
          if (response_engine_i) begin
            refused_q  <= refused_q || response_q.error;
            mismatch_q <= mismatch_q || (response_q.rdata != '0);
          end
          if (!engine_in_flight_i) begin
            state_q <= ZERO_DONE;
          end
        end

        ZERO_DONE: begin
          state_q <= ZERO_IDLE;
        end

        default: state_q <= ZERO_IDLE;
      endcase
    end
  end

  always_comb begin
    owner_zero_rsp_o = '0;
    job_zero_rsp_o   = '0;
    if (zero_done) begin
      if (from_owner_q) begin
        owner_zero_rsp_o.done = 1'b1;
        owner_zero_rsp_o.ok = !mismatch_q && !refused_q;
        owner_zero_rsp_o.refused = refused_q;
      end else begin
        job_zero_rsp_o.done = 1'b1;
        job_zero_rsp_o.ok = !mismatch_q && !refused_q;
        job_zero_rsp_o.refused = refused_q;
      end
    end
  end

  // OUTPUTS
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_engine_record
    assign engine_here_o[s] = state_q != ZERO_IDLE && has_record_q && record_q == slot_id_t'(s);
  end

  assign accept_owner_o = accept_owner;
  assign engine_active_o = engine_active;
  assign engine_issue_o = engine_issue;
  assign engine_write_o = (state_q == ZERO_WRITE);
  assign engine_part_o = zero_part_q;
  assign engine_slot_o = engine_slot;
  assign engine_word_o = word_q;
  assign engine_fail_o = zero_done && mismatch_q;
  assign engine_running_o = state_q != ZERO_IDLE;
  assign engine_holds_o = state_q != ZERO_IDLE && has_record_q;
  assign record_o = record_q;
  assign zero_first_o = zero_first_q;
  assign zero_length_o = zero_length_q;
  assign zero_taken_o = (state_q == ZERO_FIND) && !from_owner_q;
  assign find_clears_o = (state_q == ZERO_FIND) && has_record_q && (from_owner_q || !range_bad);
  assign write_clears_o = engine_issue && state_q == ZERO_WRITE && word_q == '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_engine_after_use :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == ZERO_WAIT ##1 state_q == ZERO_WRITE |-> $past(
      record_free
  ));
  a_engine_waits_writer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == ZERO_WRITE || state_q == ZERO_READ) && has_record_q |->
      quiet_i[record_q] && !writing_i[record_q]);
  a_engine_takes_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == ZERO_IDLE ##1 state_q == ZERO_SEEK |-> record_free);
  a_owner_taken_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept_owner |-> owner_free);
  a_job_taken_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept_job |-> job_free);
  a_owner_zero_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    owner_zero_req_i.valid && !owner_zero_ready_o |=> owner_zero_req_i.valid &&
      $stable(
      owner_zero_req_i
  ));
  a_owner_after_job_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept_owner && owner_has_i |-> !owner_record_pending_i);
`endif

endmodule
