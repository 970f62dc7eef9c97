// Test of a write claim's range against the other live records, from the lookup request on.
module srg_keystore_overlap
  import srg_pkg::*;
  import srg_keystore_pkg::*;
#(
    parameter srg_cfg_t CFG = SRG_DEFAULT_CFG
) (
    input logic clk_i,
    input logic rst_ni,

    // the write claim's range in the request cycle, and the claim of the claim cycle
    input slot_id_t    ask_slot_i,
    input key_length_t ask_length_i,
    input slot_id_t    claim_slot_i,
    input key_claim_e  claim_i,
    input key_length_t claim_length_i,  // slots that a write claim granted now will hold

    // record table
    input logic        [CFG.num_key_slots-1:0] live_i,   // live in the registered table
    input key_length_t [CFG.num_key_slots-1:0] length_i,

    // grant and install about to enter the table
    input logic        grant_i,
    input logic        grant_void_i,
    input key_claim_e  grant_claim_i,
    input slot_id_t    grant_slot_i,
    input key_length_t grant_length_i,
    input logic        install_i,
    input logic        install_sets_valid_i,
    input slot_id_t    install_slot_i,
    input key_length_t install_length_i,

    // install taken in this cycle
    input slot_id_t    arriving_slot_i,
    input key_length_t arriving_length_i,

    output logic lookup_overlap_o
);

  localparam int unsigned NUM_SLOTS = CFG.num_key_slots;
  localparam int unsigned SLOT_COUNT_W = SLOT_ID_W + 1;

  // RECORD OVERLAP
  // A write claim at header K of length L meets another record when a live header h other than K
  // lies below K + L and its record reaches past K. A record counts as live while it is valid,
  // written, zeroized or still read by counted users.
  // Every header has its own comparator, evaluated in the request's cycle on the registered table
  // and on the grant and install that are about to enter it, and ORed in registered groups. The
  // validator drives the slot and length from its own registers, so the comparators start early.
  // The claim cycle adds the grant and install of its own cycle to the groups. Their slots and
  // lengths are known in the request cycle already, so their range tests are registered there and
  // the claim cycle only adds whether they were taken (a_claim_overlap_early).
  // A header becomes live or longer only through the grant and install registers, because users
  // and KEY_ZEROIZE claims need a valid record, a context needs a held one (a_hold_no_overflow),
  // and the engine and the owner change take only live records. So no header of the claim
  // cycle's table is missed, which a_overlap_kept checks against the one-cycle test.
  localparam int unsigned OVERLAP_GROUP = 4;
  localparam int unsigned OVERLAP_GROUPS = (NUM_SLOTS + OVERLAP_GROUP - 1) / OVERLAP_GROUP;

  logic [    SLOT_COUNT_W:0] ask_end;  // end of the range in the request's own cycle
  logic [    SLOT_COUNT_W:0] claim_end_q;
  logic [     NUM_SLOTS-1:0] overlap_here;
  logic [OVERLAP_GROUPS-1:0] overlap_group;
  logic [OVERLAP_GROUPS-1:0] overlap_group_q;
  logic                      ask_grant_overlap;
  logic                      ask_install_overlap;
  logic                      ask_claim_overlap_q;  // the grant or install of the request cycle
  logic                      grant_meets;
  logic                      grant_meets_q;  // the claim cycle's grant, if taken, meets the range
  logic                      install_meets;
  logic                      install_meets_q;  // the same for the claim cycle's install
  logic                      grant_overlap;
  logic                      install_overlap;
  logic                      lookup_overlap;

  function automatic logic meets(slot_id_t header, key_length_t length, slot_id_t first,
                                 logic [SLOT_COUNT_W:0] last_end);
    return header != first && {2'b0, header} < last_end
        && {2'b0, header} + (SLOT_COUNT_W + 1)'(length) > {2'b0, first};
  endfunction

  // request cycle
  assign ask_end = {2'b0, ask_slot_i} + (SLOT_COUNT_W + 1)'(ask_length_i);

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_overlap
    assign overlap_here[s] = live_i[s] && meets(slot_id_t'(s), length_i[s], ask_slot_i, ask_end);
  end

  always_comb begin
    overlap_group = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      overlap_group[s/OVERLAP_GROUP] |= overlap_here[s];
    end
  end

  // An install that a zeroization clears still writes the length, so it is tested here whatever
  // its valid bit.
  assign ask_grant_overlap = grant_i && !grant_void_i && grant_claim_i == KEY_CLAIM_WRITE && meets(
      grant_slot_i, grant_length_i, ask_slot_i, ask_end
  );
  assign ask_install_overlap = install_i && meets(
      install_slot_i, install_length_i, ask_slot_i, ask_end
  );

  // range tests of the grant and install that enter their registers at the end of this cycle
  assign grant_meets = claim_i == KEY_CLAIM_WRITE && meets(
      claim_slot_i, claim_length_i, ask_slot_i, ask_end
  );
  assign install_meets = meets(arriving_slot_i, arriving_length_i, ask_slot_i, ask_end);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_end_q <= '0;
      overlap_group_q <= '0;
      ask_claim_overlap_q <= 1'b0;
      grant_meets_q <= 1'b0;
      install_meets_q <= 1'b0;
    end else begin
      claim_end_q <= ask_end;
      overlap_group_q <= overlap_group;
      ask_claim_overlap_q <= ask_grant_overlap || ask_install_overlap;
      grant_meets_q <= grant_meets;
      install_meets_q <= install_meets;
    end
  end

  // claim cycle
  assign grant_overlap = grant_i && !grant_void_i && grant_meets_q;
  assign install_overlap = install_i && install_sets_valid_i && install_meets_q;
  assign lookup_overlap = (|overlap_group_q) || ask_claim_overlap_q || grant_overlap
      || install_overlap;
  assign lookup_overlap_o = lookup_overlap;

  // ASSERTIONS
`ifndef SYNTHESIS
  // one-cycle record test on the claim cycle's table, grant and install
  logic [NUM_SLOTS-1:0] table_overlap;
  logic                 table_grant_overlap;
  logic                 table_install_overlap;

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_table_overlap
    assign table_overlap[s] = live_i[s] && meets(
        slot_id_t'(s), length_i[s], claim_slot_i, claim_end_q
    );
  end

  assign table_grant_overlap = grant_i && !grant_void_i && grant_claim_i == KEY_CLAIM_WRITE
      && meets(
      grant_slot_i, grant_length_i, claim_slot_i, claim_end_q
  );
  assign table_install_overlap = install_i && install_sets_valid_i && meets(
      install_slot_i, install_length_i, claim_slot_i, claim_end_q
  );

  a_overlap_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (|table_overlap) || table_grant_overlap || table_install_overlap |-> lookup_overlap);
  a_claim_overlap_early :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    grant_overlap == table_grant_overlap && install_overlap == table_install_overlap);
`endif

endmodule
