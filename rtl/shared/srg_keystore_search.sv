// Search for the record that holds the slot of a waiting owner change, and its mark.
module srg_keystore_search
  import srg_pkg::*;
  import srg_keystore_pkg::*;
#(
    parameter srg_cfg_t CFG = SRG_DEFAULT_CFG
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                             owner_zero_valid_i,
    input slot_id_t                         owner_zero_first_i,
    input logic                             accept_owner_i,
    input logic     [CFG.num_key_slots-1:0] record_live_i,

    // state of the header found
    output slot_id_t    cover_header_o,
    input  key_length_t header_length_i,
    input  logic        header_live_i,

    // mark of the record that holds the slot
    output logic                             owner_mark_o,
    output logic                             mark_holds_o,
    output logic                             owner_marked_o,
    output logic                             owner_has_o,
    output slot_id_t                         owner_record_o,
    output logic     [CFG.num_key_slots-1:0] owner_here_o
);

  localparam int unsigned NUM_SLOTS = CFG.num_key_slots;
  localparam int unsigned SLOT_COUNT_W = SLOT_ID_W + 1;

  // COVERING RECORD
  // An owner change names any slot. The record that holds it starts at the nearest live header at
  // or below the slot, live meaning valid, written, zeroized, taken by the engine or still read by
  // counted users. A record whose valid bit is already clear must still be found, because its
  // users read the slot.
  // The search takes three cycles (target, the tree's middle level, then header), after which the
  // waiting owner change marks the record, clears its valid bit and keeps the header until the
  // engine takes it. The request stays unchanged until it is taken. Writers are kept off its slot
  // from the request's first cycle (zero_range_hit), so no record that holds the slot appears
  // while the search runs.
  slot_id_t       cover_target_q;
  logic           cover_found;
  slot_id_t       cover_header;
  logic           cover_found_q;
  slot_id_t       cover_header_q;
  slot_id_t       cover_middle_slot_q;  // the target of the registered middle level
  slot_id_t       cover_slot_q;  // the target the header was found for
  logic           cover_holds;
  logic     [1:0] owner_age_q;  // cycles the owner change has waited, up to three
  logic           owner_mark;
  logic           mark_holds;
  logic           owner_marked_q;
  logic           owner_has_q;
  slot_id_t       owner_record_q;

  // The highest candidate is found by a binary tree, because a loop that keeps the last match
  // synthesizes to a chain through every slot. Node n has the children 2n and 2n+1, and the leaves
  // start at COVER_LEAVES. The nodes from COVER_MIDDLE to 2 COVER_MIDDLE - 1 are registered.
  localparam int unsigned COVER_LEAVES = 2 ** $clog2(NUM_SLOTS);
  localparam int unsigned COVER_MIDDLE = (COVER_LEAVES > 16) ? COVER_LEAVES / 16 : 1;

  logic     [2*COVER_LEAVES-1:COVER_MIDDLE] cover_any;
  slot_id_t [2*COVER_LEAVES-1:COVER_MIDDLE] cover_index;
  logic     [2*COVER_MIDDLE-1:COVER_MIDDLE] cover_middle_any_q;
  slot_id_t [2*COVER_MIDDLE-1:COVER_MIDDLE] cover_middle_index_q;
  logic     [           2*COVER_MIDDLE-1:1] upper_any;
  slot_id_t [           2*COVER_MIDDLE-1:1] upper_index;

  always_comb begin
    for (int s = 0; s < COVER_LEAVES; s++) begin
      cover_any[COVER_LEAVES+s]   = 1'b0;
      cover_index[COVER_LEAVES+s] = slot_id_t'(s);
      if (s < NUM_SLOTS) begin
        cover_any[COVER_LEAVES+s] = record_live_i[s] && slot_id_t'(s) <= cover_target_q;
      end
    end
    for (int n = COVER_LEAVES - 1; n >= COVER_MIDDLE; n--) begin
      cover_any[n]   = cover_any[2*n] || cover_any[2*n+1];
      cover_index[n] = cover_any[2*n+1] ? cover_index[2*n+1] : cover_index[2*n];
    end
  end

  always_comb begin
    for (int n = COVER_MIDDLE; n < 2 * COVER_MIDDLE; n++) begin
      upper_any[n]   = cover_middle_any_q[n];
      upper_index[n] = cover_middle_index_q[n];
    end
    for (int n = COVER_MIDDLE - 1; n >= 1; n--) begin
      upper_any[n]   = upper_any[2*n] || upper_any[2*n+1];
      upper_index[n] = upper_any[2*n+1] ? upper_index[2*n+1] : upper_index[2*n];
    end
    cover_found  = upper_any[1];
    cover_header = cover_found ? upper_index[1] : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cover_target_q <= '0;
      cover_middle_any_q <= '0;
      cover_middle_index_q <= '0;
      cover_middle_slot_q <= '0;
      cover_found_q <= 1'b0;
      cover_header_q <= '0;
      cover_slot_q <= '0;
    end else begin
      cover_target_q <= owner_zero_first_i;
      cover_middle_any_q <= cover_any[2*COVER_MIDDLE-1:COVER_MIDDLE];
      cover_middle_index_q <= cover_index[2*COVER_MIDDLE-1:COVER_MIDDLE];
      cover_middle_slot_q <= cover_target_q;
      cover_found_q <= cover_found;
      cover_header_q <= cover_header;
      cover_slot_q <= cover_middle_slot_q;
    end
  end

  // MARK
  assign cover_holds = cover_found_q && ({1'b0, cover_header_q} + SLOT_COUNT_W'(header_length_i)
      > {1'b0, cover_slot_q});
  assign owner_mark = owner_zero_valid_i && owner_age_q == 2'd3 && !owner_marked_q;
  assign mark_holds = cover_holds && header_live_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_age_q <= '0;
      owner_marked_q <= 1'b0;
      owner_has_q <= 1'b0;
      owner_record_q <= '0;
    end else begin
      if (!owner_zero_valid_i || accept_owner_i) begin
        owner_age_q <= '0;
      end else if (owner_age_q != 2'd3) begin
        owner_age_q <= owner_age_q + 1'b1;
      end
      if (owner_mark) begin
        owner_marked_q <= 1'b1;
        owner_has_q <= mark_holds;
        owner_record_q <= cover_header_q;
      end
      if (accept_owner_i) begin
        owner_marked_q <= 1'b0;
      end
    end
  end

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_owner_record
    assign owner_here_o[s] = owner_marked_q && owner_has_q && owner_record_q == slot_id_t'(s);
  end

  assign cover_header_o = cover_header_q;
  assign owner_mark_o = owner_mark;
  assign mark_holds_o = mark_holds;
  assign owner_marked_o = owner_marked_q;
  assign owner_has_o = owner_has_q;
  assign owner_record_o = owner_record_q;

endmodule
