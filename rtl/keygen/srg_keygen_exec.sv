// Key-generation step executor: one bounded step of one context on the shared engines.
module srg_keygen_exec
  import srg_pkg::*;
  import srg_keygen_pkg::*;
  import srg_keygen_exec_pkg::*;
#(
    parameter srg_cfg_t CFG = SRG_DEFAULT_CFG,
    parameter type div_req_t = srg_divstep_pkg::div_req_t,
    parameter type div_rsp_t = srg_divstep_pkg::div_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // step
    input  logic        start_i,
    input  kg_ticket_t  ticket_i,
    input  logic        abort_i,    // the context's partition is in reset
    output logic        busy_o,
    output logic        done_o,
    output kg_outcome_e outcome_o,
    output logic        above_o,    // the sieved q is above p
    output kg_draw_t    draw_o,     // draw progress at a yield

    // key store, shared phase
    output key_req_t key_req_o,
    input  logic     key_gnt_i,
    input  key_rsp_t key_rsp_i,

    // entropy
    input  logic       entropy_valid_i,
    output logic       entropy_ready_o,
    input  host_word_t entropy_word_i,
    input  logic       entropy_fail_i
);

  typedef kg_index_t index_t;

  typedef enum logic [4:0] {
    EX_IDLE,
    EX_CLEAR,
    EX_DRAW_TAKE,
    EX_DRAW_WRITE,
    EX_SIEVE_REF,
    EX_SIEVE_READ,
    EX_SIEVE_END,
    EX_Y_WRITE,
    EX_DIV,
    EX_HEADER,
    EX_SWAP_READ_A,
    EX_SWAP_READ_B,
    EX_SWAP_WRITE_A,
    EX_SWAP_WRITE_B,
    EX_ZERO_WRITE,
    EX_ZERO_READ,
    EX_DONE
  } state_e;

  // STEP STATE
  state_e state_q;
  kg_ticket_t ticket_q;
  index_t index_q;
  host_word_t data_q;
  host_word_t other_q;  // second word of an exchange
  logic issued_q;  // key access taken by the key store, response pending
  kg_outcome_e outcome_q;
  logic slot_error_q;
  logic mismatch_q;
  kg_order_e order_q;
  logic nonzero_q;
  logic above_q;
  logic pair_q;  // exchange of dp and dq after p and q

  // RECORD GEOMETRY
  // Half-size fields are ceil(n / 1024) slots. A prime has ceil(n / 128) words.
  // verilator lint_off UNUSEDSIGNAL
  logic [SIZE_W-1:0] half_slots;  // low bits only
  // verilator lint_on UNUSEDSIGNAL
  index_t prime_words;
  index_t record_words;
  logic half_top;
  slot_id_t prime_slot;
  slot_id_t other_slot;
  slot_id_t crt_slot;  // dp or dq, whose word 0 holds y and then e - x
  slot_id_t qinv_slot;
  slot_id_t swap_slot;  // p or dp, exchanged with the field after it
  index_t scalar_words;
  index_t draw_top;

  assign half_slots = (ticket_q.size_bits + SIZE_W'(1023)) >> 10;
  assign prime_words = index_t'((ticket_q.size_bits + SIZE_W'(127)) >> 7);
  assign record_words = index_t'({ticket_q.length, 3'b000});
  assign half_top = ticket_q.size_bits[6];
  assign prime_slot = ticket_q.base + 1'b1 + (ticket_q.prime ? slot_id_t'(half_slots) : '0);
  assign other_slot = ticket_q.base + 1'b1 + (ticket_q.prime ? '0 : slot_id_t'(half_slots));
  assign crt_slot = ticket_q.base + 1'b1 + slot_id_t'(half_slots) * (ticket_q.prime ? 3 : 2);
  assign qinv_slot = ticket_q.base + 1'b1 + slot_id_t'(half_slots) * 4;
  assign swap_slot = ticket_q.base + 1'b1 + (pair_q ? slot_id_t'(half_slots) * 2 : '0);
  assign scalar_words = index_t'(curve_words(ticket_q.curve));
  assign draw_top = ticket_q.rsa ? prime_words - 1'b1 : scalar_words - 1'b1;

  function automatic slot_id_t slot_of(slot_id_t field, index_t index);
    return field + slot_id_t'(index >> SLOT_WORD_W);
  endfunction

  // TRIAL DIVISION
  logic      sieve_start;
  logic      sieve_clear;
  logic      sieve_ref;
  logic      sieve_word;
  logic      sieve_ready;
  logic      sieve_composite;
  exponent_t sieve_y;
  logic      sieve_close;
  logic      sieve_above;

  srg_keygen_sieve u_sieve (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (sieve_start),
      .clear_i     (sieve_clear),
      .exponent_i  (ticket_i.exponent),
      .half_top_i  (half_top),
      .ref_valid_i (sieve_ref),
      .word_valid_i(sieve_word),
      .word_i      (key_rsp_i.rdata),
      .ready_o     (sieve_ready),
      .composite_o (sieve_composite),
      .y_o         (sieve_y),
      .close_o     (sieve_close),
      .above_o     (sieve_above)
  );

  // DIVSTEP OPERATION
  logic        div_start;
  logic        div_stoppable;
  logic        div_done;
  kg_outcome_e div_outcome;
  logic        div_key_want;
  logic        div_key_write;
  slot_id_t    div_key_slot;
  index_t      div_key_index;
  host_word_t  div_key_data;
  slot_id_t    p_slot;
  slot_id_t    q_slot;
  logic        key_back;
  logic        stop;

  assign p_slot = ticket_q.base + 1'b1;
  assign q_slot = ticket_q.base + 1'b1 + slot_id_t'(half_slots);
  assign div_start = state_q == EX_IDLE && start_i &&
      ticket_i.step inside {STEP_INVERT, STEP_EXACT, STEP_QINV};

  srg_keygen_exec_div #(
      .CFG      (CFG),
      .div_req_t(div_req_t),
      .div_rsp_t(div_rsp_t)
  ) u_div (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (div_start),
      .ticket_i     (ticket_q),
      .abort_i      (abort_i),
      .stop_i       (stop),
      .stoppable_o  (div_stoppable),
      .done_o       (div_done),
      .outcome_o    (div_outcome),
      .p_slot_i     (p_slot),
      .q_slot_i     (q_slot),
      .prime_slot_i (prime_slot),
      .crt_slot_i   (crt_slot),
      .qinv_slot_i  (qinv_slot),
      .prime_words_i(prime_words),
      .key_want_o   (div_key_want),
      .key_write_o  (div_key_write),
      .key_slot_o   (div_key_slot),
      .key_index_o  (div_key_index),
      .key_data_o   (div_key_data),
      .key_back_i   (key_back),
      .key_rdata_i  (key_rsp_i.rdata)
  );

  // the response of this state's access, one in flight
  assign key_back = issued_q && key_rsp_i.valid;

  // KEY PORT
  // One access in flight. The request stays up until the shared phase grants it, and its
  // response comes back before the next shared phase.
  logic       key_want;
  logic       key_write;
  slot_id_t   key_slot;
  index_t     key_index;
  host_word_t key_data;

  always_comb begin
    key_want  = 1'b0;
    key_write = 1'b0;
    key_slot  = '0;
    key_index = index_q;
    key_data  = '0;
    unique case (state_q)
      EX_CLEAR, EX_ZERO_WRITE: begin
        key_want  = 1'b1;
        key_write = 1'b1;
        key_slot  = ticket_q.base;
      end
      EX_ZERO_READ: begin
        key_want = 1'b1;
        key_slot = ticket_q.base;
      end
      EX_DRAW_WRITE: begin
        key_want  = 1'b1;
        key_write = 1'b1;
        key_slot  = ticket_q.rsa ? prime_slot : ticket_q.base + 1'b1;
        key_data  = data_q;
      end
      EX_SIEVE_REF: begin
        key_want = 1'b1;
        key_slot = other_slot;
      end
      EX_SIEVE_READ: begin
        key_want = sieve_ready;
        key_slot = prime_slot;
      end
      EX_Y_WRITE: begin
        key_want  = 1'b1;
        key_write = 1'b1;
        key_slot  = crt_slot;
        key_index = '0;
        key_data  = host_word_t'(sieve_y);
      end
      EX_SWAP_READ_A: begin
        key_want = 1'b1;
        key_slot = swap_slot;
      end
      EX_SWAP_READ_B: begin
        key_want = 1'b1;
        key_slot = swap_slot + slot_id_t'(half_slots);
      end
      EX_SWAP_WRITE_A: begin
        key_want  = 1'b1;
        key_write = 1'b1;
        key_slot  = swap_slot;
        key_data  = ticket_q.swap ? other_q : data_q;
      end
      EX_SWAP_WRITE_B: begin
        key_want  = 1'b1;
        key_write = 1'b1;
        key_slot  = swap_slot + slot_id_t'(half_slots);
        key_data  = ticket_q.swap ? data_q : other_q;
      end
      EX_DIV: begin
        key_want  = div_key_want;
        key_write = div_key_write;
        key_slot  = div_key_slot;
        key_index = div_key_index;
        key_data  = div_key_data;
      end
      EX_HEADER: begin
        key_want = 1'b1;
        key_write = 1'b1;
        key_slot = ticket_q.base;
        key_data = index_q[0] ? host_word_t'(ticket_q.length)
            : {ticket_q.exponent, 8'h00, ticket_q.size_bits, 8'(KEY_KIND_RSA)};
      end
      default: ;
    endcase
  end

  // An abort is taken between accesses of a clear, a sieve, a result, a header or an exchange.
  // Other states finish their access first.
  logic stoppable;

  assign stoppable = state_q inside {EX_CLEAR, EX_SIEVE_REF, EX_SIEVE_READ, EX_HEADER,
                                     EX_SWAP_READ_A} || (state_q == EX_DIV && div_stoppable);
  assign stop = abort_i && stoppable && !issued_q;

  always_comb begin
    key_req_o = '0;
    key_req_o.valid = key_want && !issued_q && !(abort_i && stoppable);
    key_req_o.write = key_write;
    key_req_o.part = ticket_q.part;
    key_req_o.slot = slot_of(key_slot, key_index);
    key_req_o.word = key_index[SLOT_WORD_W-1:0];
    key_req_o.wdata = key_data;
  end

  // STEP SEQUENCE
  logic   draw_last;
  logic   in_range;
  index_t draw_words;
  index_t draw_resume;  // a draw that yielded goes on from its next word

  assign draw_words = ticket_i.rsa ? index_t'((ticket_i.size_bits + SIZE_W'(127)) >> 7)
      : index_t'(curve_words(
      ticket_i.curve
  ));
  assign draw_resume = draw_words - index_t'(ticket_i.draw.words) - 1'b1;

  assign draw_last = index_q == '0;
  assign in_range = ticket_q.curve == CURVE_X25519 || (order_q == ORDER_BELOW && nonzero_q);
  assign entropy_ready_o = state_q == EX_DRAW_TAKE && entropy_valid_i && !entropy_fail_i
                           && !abort_i;

  always_comb begin
    sieve_start = start_i && ticket_i.step == STEP_SIEVE;
    sieve_clear = state_q == EX_DONE;
    sieve_ref   = state_q == EX_SIEVE_REF && key_back;
    sieve_word  = state_q == EX_SIEVE_READ && key_back;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= EX_IDLE;
      ticket_q <= '0;
      index_q <= '0;
      data_q <= '0;
      other_q <= '0;
      issued_q <= 1'b0;
      outcome_q <= OUT_NEXT;
      slot_error_q <= 1'b0;
      mismatch_q <= 1'b0;
      order_q <= ORDER_EQUAL;
      nonzero_q <= 1'b0;
      above_q <= 1'b0;
      pair_q <= 1'b0;
    end else begin
      if (key_req_o.valid && key_gnt_i) begin
        issued_q <= 1'b1;
      end
      if (key_back) begin
        issued_q <= 1'b0;
        if (key_rsp_i.error) begin
          slot_error_q <= 1'b1;
        end
      end

      unique case (state_q)
        EX_IDLE: begin
          if (start_i) begin
            ticket_q <= ticket_i;
            outcome_q <= OUT_NEXT;
            slot_error_q <= 1'b0;
            mismatch_q <= 1'b0;
            data_q <= '0;
            order_q <= ORDER_EQUAL;
            nonzero_q <= 1'b0;
            above_q <= 1'b0;
            pair_q <= 1'b0;
            index_q <= '0;
            unique case (ticket_i.step)
              STEP_CLEAR: state_q <= EX_CLEAR;
              STEP_DRAW: begin
                state_q   <= EX_DRAW_TAKE;
                index_q   <= draw_resume;
                order_q   <= ticket_i.draw.order;
                nonzero_q <= ticket_i.draw.nonzero;
              end
              STEP_SIEVE: begin
                state_q <= ticket_i.prime ? EX_SIEVE_REF : EX_SIEVE_READ;
                index_q <= index_t'((ticket_i.size_bits + SIZE_W'(127)) >> 7) - 1'b1;
              end
              STEP_INVERT, STEP_EXACT, STEP_QINV: state_q <= EX_DIV;
              STEP_SWAP: state_q <= EX_SWAP_READ_A;
              STEP_HEADER: state_q <= EX_HEADER;
              STEP_ZERO: state_q <= EX_ZERO_WRITE;
              default: state_q <= EX_DONE;
            endcase
          end
        end

        // record clear and zeroization
        EX_CLEAR, EX_ZERO_WRITE: begin
          if (stop && state_q == EX_CLEAR) begin
            outcome_q <= OUT_ABORTED;
            state_q   <= EX_DONE;
          end else if (key_back) begin
            if (key_rsp_i.error && state_q == EX_CLEAR) begin
              outcome_q <= OUT_SLOT;
              state_q   <= EX_DONE;
            end else if (index_q == record_words - 1'b1) begin
              index_q <= '0;
              state_q <= (state_q == EX_CLEAR) ? EX_DONE : EX_ZERO_READ;
            end else begin
              index_q <= index_q + 1'b1;
            end
          end
        end

        EX_ZERO_READ: begin
          if (key_back) begin
            if (key_rsp_i.rdata != '0) begin
              mismatch_q <= 1'b1;
            end
            if (index_q == record_words - 1'b1) begin
              state_q <= EX_DONE;
            end else begin
              index_q <= index_q + 1'b1;
            end
          end
        end

        // candidates and scalars, most significant word first
        EX_DRAW_TAKE: begin
          if (abort_i) begin
            outcome_q <= OUT_ABORTED;
            state_q   <= EX_DONE;
          end else if (entropy_fail_i) begin
            outcome_q <= OUT_ENTROPY;
            state_q   <= EX_DONE;
          end else if (entropy_valid_i) begin
            data_q  <= draw_mask(ticket_q, index_q, draw_top, entropy_word_i, half_top);
            state_q <= EX_DRAW_WRITE;
          end else begin
            outcome_q <= OUT_YIELD;
            state_q   <= EX_DONE;
          end
        end

        EX_DRAW_WRITE: begin
          if (key_back) begin
            if (order_q == ORDER_EQUAL) begin
              if (data_q < curve_order_word(ticket_q.curve, 4'(index_q))) begin
                order_q <= ORDER_BELOW;
              end else if (data_q > curve_order_word(ticket_q.curve, 4'(index_q))) begin
                order_q <= ORDER_ABOVE;
              end
            end
            nonzero_q <= nonzero_q || data_q != '0;
            if (key_rsp_i.error) begin
              outcome_q <= OUT_SLOT;
              state_q   <= EX_DONE;
            end else if (draw_last) begin
              state_q <= EX_DONE;
            end else begin
              index_q <= index_q - 1'b1;
              state_q <= EX_DRAW_TAKE;
            end
          end
        end

        // trial division, with p's top words first when sieving q
        EX_SIEVE_REF: begin
          if (stop) begin
            outcome_q <= OUT_ABORTED;
            state_q   <= EX_DONE;
          end else if (key_back) begin
            if (index_q == prime_words - index_t'(2)) begin
              index_q <= prime_words - 1'b1;
              state_q <= EX_SIEVE_READ;
            end else begin
              index_q <= index_q - 1'b1;
            end
          end
        end

        EX_SIEVE_READ: begin
          if (stop) begin
            outcome_q <= OUT_ABORTED;
            state_q   <= EX_DONE;
          end else if (key_back) begin
            if (draw_last) begin
              state_q <= EX_SIEVE_END;
            end else begin
              index_q <= index_q - 1'b1;
            end
          end
        end

        EX_SIEVE_END: begin
          if (sieve_ready) begin
            above_q <= ticket_q.prime && sieve_above;
            if (sieve_composite || (ticket_q.prime && sieve_close)) begin
              outcome_q <= OUT_REJECT;
              state_q   <= EX_DONE;
            end else begin
              state_q <= EX_Y_WRITE;
            end
          end
        end

        EX_Y_WRITE: begin
          if (key_back) begin
            state_q <= EX_DONE;
          end
        end

        EX_DIV: begin
          if (div_done) begin
            outcome_q <= div_outcome;
            state_q   <= EX_DONE;
          end
        end

        EX_HEADER: begin
          if (stop) begin
            outcome_q <= OUT_ABORTED;
            state_q   <= EX_DONE;
          end else if (key_back) begin
            if (index_q[0]) begin
              state_q <= EX_DONE;
            end else begin
              index_q <= index_q + 1'b1;
            end
          end
        end

        // Both field pairs are read and written back in every generation, exchanged or not, so
        // the step takes the same time whichever prime came out larger.
        EX_SWAP_READ_A: begin
          if (stop) begin
            outcome_q <= OUT_ABORTED;
            state_q   <= EX_DONE;
          end else if (key_back) begin
            data_q  <= key_rsp_i.rdata;
            state_q <= EX_SWAP_READ_B;
          end
        end

        EX_SWAP_READ_B: begin
          if (key_back) begin
            other_q <= key_rsp_i.rdata;
            state_q <= EX_SWAP_WRITE_A;
          end
        end

        EX_SWAP_WRITE_A: begin
          if (key_back) begin
            state_q <= EX_SWAP_WRITE_B;
          end
        end

        EX_SWAP_WRITE_B: begin
          if (key_back) begin
            state_q <= EX_SWAP_READ_A;
            if (index_q == prime_words - 1'b1) begin
              index_q <= '0;
              pair_q  <= 1'b1;
              if (pair_q) begin
                state_q <= EX_DONE;
              end
            end else begin
              index_q <= index_q + 1'b1;
            end
          end
        end

        EX_DONE: begin
          state_q <= EX_IDLE;
          index_q <= '0;
          data_q  <= '0;
          other_q <= '0;
          pair_q  <= 1'b0;
        end

        default: state_q <= EX_IDLE;
      endcase
    end
  end

  // OUTCOME
  always_comb begin
    outcome_o = outcome_q;
    if (ticket_q.step == STEP_ZERO) begin
      outcome_o = mismatch_q ? OUT_FAULT : OUT_NEXT;
    end else if (outcome_q == OUT_NEXT && slot_error_q) begin
      outcome_o = OUT_SLOT;
    end else if (outcome_q == OUT_NEXT && ticket_q.step == STEP_DRAW && !ticket_q.rsa && !in_range)
    begin
      outcome_o = OUT_REJECT;
    end
  end

  assign above_o = above_q;
  assign draw_o  = '{words: KG_DRAWN_W'(draw_top - index_q), order: order_q, nonzero: nonzero_q};
  assign done_o  = state_q == EX_DONE;
  assign busy_o  = state_q != EX_IDLE;

  // ASSERTIONS
`ifndef SYNTHESIS
  start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == EX_IDLE)
  else $error("step started while the executor is busy");

  one_key_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) key_rsp_i.valid |-> issued_q)
  else $error("key store response without an access");

  // verilog_format: off
  key_request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   key_req_o.valid && !key_gnt_i && !abort_i |=> abort_i
                   || (key_req_o.valid && $stable(key_req_o)))
  else $error("key store request changed before its grant");
  // verilog_format: on

`endif

endmodule
