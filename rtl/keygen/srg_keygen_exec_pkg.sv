// Word masks of draws and divstep operand plans of the key generator's executor.
package srg_keygen_exec_pkg;
  import srg_pkg::*;
  import srg_keygen_pkg::*;
  import srg_divstep_pkg::*;

  localparam int unsigned KG_INDEX_W = KEY_LEN_W + SLOT_WORD_W;  // a word of a whole record

  typedef logic [KG_INDEX_W-1:0] kg_index_t;

  // DRAW MASKS
  // Prime candidates get their top two bits and bit 0 set. Scalars are cut to the curve size,
  // and X25519 scalars are clamped.
  // verilator lint_off UNUSEDSIGNAL
  function automatic host_word_t draw_mask(kg_ticket_t ticket, kg_index_t index, kg_index_t top,
                                           host_word_t word, logic half);
    host_word_t value;
    value = word;
    if (ticket.rsa) begin
      if (index == top) begin
        value = half ? {32'h0, word[31:0] | 32'hC000_0000} : word | 64'hC000_0000_0000_0000;
      end
      if (index == '0) begin
        value[0] = 1'b1;
      end
    end else if (ticket.curve == CURVE_X25519) begin
      if (index == top) begin
        value = {2'b01, word[61:0]};
      end
      if (index == '0) begin
        value[2:0] = 3'b000;
      end
    end else if (ticket.curve == CURVE_P521 && index == top) begin
      value = {55'h0, word[8:0]};
    end
    return value;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // DIVSTEP OPERANDS
  // Operands go in the order f (or a), then g (or c), then e. A field operand is read from the key
  // store word by word, and e comes from the ticket.
  typedef struct packed {
    div_load_e sel;
    logic      from_key;
    slot_id_t  field;
    kg_index_t words;
    logic      clear_low;  // p - 1 from odd p
    logic      last;
  } operand_t;

  // verilator lint_off UNUSEDSIGNAL
  function automatic operand_t operand_of(
      kg_ticket_t ticket, logic [1:0] index, slot_id_t first_slot, slot_id_t second_slot,
      slot_id_t own_slot, slot_id_t scratch_field, kg_index_t words);
    operand_t value;
    value = '0;
    unique case (ticket.step)
      STEP_INVERT: begin
        value.sel = (index == 2'd0) ? DIV_LOAD_F : DIV_LOAD_G;
        value.from_key = index == 2'd1;
        value.field = scratch_field;
        value.words = kg_index_t'(1);
        value.last = index == 2'd1;
      end
      STEP_EXACT: begin
        value.sel = (index == 2'd0) ? DIV_LOAD_F : (index == 2'd1) ? DIV_LOAD_C : DIV_LOAD_E;
        value.from_key = index != 2'd2;
        value.field = (index == 2'd0) ? own_slot : scratch_field;
        value.words = (index == 2'd0) ? words : kg_index_t'(1);
        value.clear_low = index == 2'd0;
        value.last = index == 2'd2;
      end
      default: begin
        value.sel = (index == 2'd0) ? DIV_LOAD_F : DIV_LOAD_G;
        value.from_key = 1'b1;
        value.field = (index == 2'd0) ? first_slot : second_slot;
        value.words = words;
        value.last = index == 2'd1;
      end
    endcase
    return value;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
