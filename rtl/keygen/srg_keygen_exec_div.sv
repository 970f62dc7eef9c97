// Divstep operation of a key-generation step: operands from the record, the run, the result back.
module srg_keygen_exec_div
  import srg_pkg::*;
  import srg_keygen_pkg::*;
  import srg_divstep_pkg::*;
  import srg_keygen_exec_pkg::*;
#(
    parameter srg_cfg_t CFG = SRG_DEFAULT_CFG,
    parameter type div_req_t = srg_divstep_pkg::div_req_t,
    parameter type div_rsp_t = srg_divstep_pkg::div_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // operation, with the ticket held by the executor from the cycle after start
    input  logic        start_i,
    input  kg_ticket_t  ticket_i,
    input  logic        abort_i,
    input  logic        stop_i,       // abort taken between result writes
    output logic        stoppable_o,
    output logic        done_o,
    output kg_outcome_e outcome_o,

    // record fields of the ticket
    input slot_id_t  p_slot_i,
    input slot_id_t  q_slot_i,
    input slot_id_t  prime_slot_i,
    input slot_id_t  crt_slot_i,
    input slot_id_t  qinv_slot_i,
    input kg_index_t prime_words_i,

    // accesses through the executor's key port
    output logic       key_want_o,
    output logic       key_write_o,
    output slot_id_t   key_slot_o,
    output kg_index_t  key_index_o,
    output host_word_t key_data_o,
    input  logic       key_back_i,
    input  host_word_t key_rdata_i
);

  typedef kg_index_t index_t;

  typedef enum logic [3:0] {
    DV_IDLE,
    DV_LOAD,
    DV_REQUEST,
    DV_WAIT,
    DV_RESULT_READ,
    DV_RESULT_TAKE,
    DV_RESULT_WRITE,
    DV_RELEASE,
    DV_SCRUB
  } state_e;

  state_e            state_q;
  index_t            index_q;
  logic        [1:0] operand_q;
  host_word_t        data_q;
  kg_outcome_e       outcome_q;

  // DIVSTEP ENGINE
  logic              div_load_valid;
  div_load_e         div_load_sel;
  div_addr_t         div_load_addr;
  host_word_t        div_load_data;
  logic              div_req_valid;
  logic              div_req_ready;
  div_req_t          div_req;
  logic              div_rsp_valid;
  // verilator lint_off UNUSEDSIGNAL
  div_rsp_t          div_rsp;  // the ok flag only
  // verilator lint_on UNUSEDSIGNAL
  div_addr_t         div_read_addr;
  host_word_t        div_read_data;
  logic              div_release;
  logic              div_busy;
  exponent_t         exponent_less;  // e minus the inverse, stored in place of it

  srg_keygen_divstep #(
      .CFG      (CFG),
      .div_req_t(div_req_t),
      .div_rsp_t(div_rsp_t)
  ) u_divstep (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .load_valid_i(div_load_valid),
      .load_sel_i  (2'(div_load_sel)),
      .load_addr_i (div_load_addr),
      .load_data_i (div_load_data),
      .req_valid_i (div_req_valid),
      .req_ready_o (div_req_ready),
      .req_i       (div_req),
      .rsp_valid_o (div_rsp_valid),
      .rsp_o       (div_rsp),
      .read_addr_i (div_read_addr),
      .read_data_o (div_read_data),
      .release_i   (div_release),
      .busy_o      (div_busy)
  );

  // OPERANDS AND RESULT
  operand_t operand;
  slot_id_t result_slot;
  index_t   result_words;

  assign operand = operand_of(
      ticket_i, operand_q, p_slot_i, q_slot_i, prime_slot_i, crt_slot_i, prime_words_i
  );

  always_comb begin
    result_slot  = crt_slot_i;
    result_words = index_t'(1);
    div_req      = '0;
    div_req.op   = DIV_INVERSE;
    div_req.bits = size_bits_t'(32);
    unique case (ticket_i.step)
      STEP_EXACT: begin
        result_slot  = crt_slot_i;
        result_words = prime_words_i;
        div_req.op   = DIV_EXACT;
        div_req.bits = ticket_i.size_bits >> 1;
      end
      STEP_QINV: begin
        result_slot  = qinv_slot_i;
        result_words = prime_words_i;
        div_req.bits = ticket_i.size_bits >> 1;
      end
      default: ;
    endcase
  end

  // KEY ACCESSES
  always_comb begin
    key_want_o  = 1'b0;
    key_write_o = 1'b0;
    key_slot_o  = '0;
    key_index_o = index_q;
    key_data_o  = '0;
    unique case (state_q)
      DV_LOAD: begin
        key_want_o = operand.from_key;
        key_slot_o = operand.field;
      end
      DV_RESULT_WRITE: begin
        key_want_o  = 1'b1;
        key_write_o = 1'b1;
        key_slot_o  = result_slot;
        key_data_o  = data_q;
      end
      default: ;
    endcase
  end

  assign stoppable_o = state_q == DV_RESULT_WRITE;

  // SEQUENCE
  assign div_load_valid = state_q == DV_LOAD && (operand.from_key ? key_back_i : 1'b1);
  assign div_load_sel = operand.sel;
  assign div_load_addr = div_addr_t'(index_q);
  assign div_load_data = operand.from_key
      ? (operand.clear_low && index_q == '0 ? {key_rdata_i[63:1], 1'b0} : key_rdata_i)
      : host_word_t'(ticket_i.exponent);
  assign div_req_valid = state_q == DV_REQUEST;
  assign exponent_less = ticket_i.exponent - exponent_t'(div_read_data);
  assign div_read_addr = div_addr_t'(index_q);
  assign div_release = state_q == DV_RELEASE;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= DV_IDLE;
      index_q   <= '0;
      operand_q <= '0;
      data_q    <= '0;
      outcome_q <= OUT_NEXT;
    end else begin
      unique case (state_q)
        DV_IDLE: begin
          if (start_i) begin
            index_q   <= '0;
            operand_q <= '0;
            data_q    <= '0;
            outcome_q <= OUT_NEXT;
            state_q   <= DV_LOAD;
          end
        end

        DV_LOAD: begin
          if (div_load_valid) begin
            if (index_q == operand.words - 1'b1) begin
              index_q   <= '0;
              operand_q <= operand_q + 1'b1;
              if (operand.last) begin
                state_q <= DV_REQUEST;
              end
            end else begin
              index_q <= index_q + 1'b1;
            end
          end
        end

        DV_REQUEST: begin
          if (div_req_ready) begin
            state_q <= DV_WAIT;
          end
        end

        DV_WAIT: begin
          if (div_rsp_valid) begin
            index_q <= '0;
            if (abort_i) begin
              outcome_q <= OUT_ABORTED;
              state_q   <= DV_RELEASE;
            end else if (!div_rsp.ok) begin
              outcome_q <= (ticket_i.step == STEP_INVERT) ? OUT_REJECT : OUT_INVALID;
              state_q   <= DV_RELEASE;
            end else begin
              state_q <= DV_RESULT_READ;
            end
          end
        end

        DV_RESULT_READ: begin
          state_q <= DV_RESULT_TAKE;
        end

        DV_RESULT_TAKE: begin
          data_q  <= (result_words == index_t'(1)) ? host_word_t'(exponent_less) : div_read_data;
          state_q <= DV_RESULT_WRITE;
        end

        DV_RESULT_WRITE: begin
          if (stop_i) begin
            outcome_q <= OUT_ABORTED;
            state_q   <= DV_RELEASE;
          end else if (key_back_i) begin
            data_q <= '0;
            if (index_q == result_words - 1'b1) begin
              state_q <= DV_RELEASE;
            end else begin
              index_q <= index_q + 1'b1;
              state_q <= DV_RESULT_READ;
            end
          end
        end

        DV_RELEASE: begin
          data_q  <= '0;
          index_q <= '0;
          state_q <= DV_SCRUB;
        end

        DV_SCRUB: begin
          if (!div_busy) begin
            state_q <= DV_IDLE;
          end
        end

        default: state_q <= DV_IDLE;
      endcase
    end
  end

  assign done_o    = state_q == DV_SCRUB && !div_busy;
  assign outcome_o = outcome_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == DV_IDLE)
  else $error("divstep operation started while one runs");

  divstep_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q == DV_LOAD && div_load_valid |-> !div_busy)
  else $error("divstep operand loaded while the engine is busy");
`endif

endmodule
