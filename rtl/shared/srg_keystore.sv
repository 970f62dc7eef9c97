// Key store with its slot RAM on the five-cycle frame, record claims, use counts and zeroization.
module srg_keystore
  import srg_pkg::*;
  import srg_keystore_pkg::*;
#(
    parameter srg_cfg_t CFG = SRG_DEFAULT_CFG,
    parameter type key_req_t = srg_pkg::key_req_t,
    parameter type key_rsp_t = srg_pkg::key_rsp_t,
    parameter type key_install_t = srg_pkg::key_install_t,
    parameter type key_use_t = srg_pkg::key_use_t,
    parameter type key_lookup_req_t = srg_pkg::key_lookup_req_t,
    parameter type key_lookup_t = srg_pkg::key_lookup_t,
    parameter type key_zero_req_t = srg_pkg::key_zero_req_t,
    parameter type key_zero_rsp_t = srg_pkg::key_zero_rsp_t
) (
    input logic         clk_i,
    input logic         rst_ni,
    input frame_phase_t phase_i,

    // core ports, one phase each
    input  key_req_t [CFG.num_cores-1:0] core_req_i,
    output key_rsp_t [CFG.num_cores-1:0] core_rsp_o,

    // shared phase (key generation)
    input  key_req_t shared_req_i,
    output logic     shared_gnt_o,
    output key_rsp_t shared_rsp_o,

    // ownership from the management table
    input  key_owner_t [CFG.num_key_slots-1:0] owner_i,
    output logic       [CFG.num_key_slots-1:0] key_valid_o,
    output logic       [CFG.num_key_slots-1:0] key_writing_o,
    output logic       [CFG.num_key_slots-1:0] key_quiet_o,    // no user counted

    // validator lookup and claim
    input  key_lookup_req_t lookup_i,
    output key_lookup_t     lookup_o,

    // claims given back
    input key_use_t check_release_i,  // by the validator
    input key_use_t done_release_i,  // by the completion writer
    input key_install_t install_i,
    input logic [CFG.num_partitions-1:0] part_clear_i,  // partition reset has drained

    // key-generation contexts
    input  key_lookup_req_t                          kg_claim_i,
    input  logic            [CFG.num_partitions-1:0] kg_free_i,
    output logic            [CFG.num_partitions-1:0] kg_quiet_o,

    // zeroization, from KEY_ZEROIZE jobs and from owner changes
    input  key_zero_req_t job_zero_req_i,
    output logic          job_zero_ready_o,
    output key_zero_rsp_t job_zero_rsp_o,
    input  key_zero_req_t owner_zero_req_i,
    output logic          owner_zero_ready_o,
    output key_zero_rsp_t owner_zero_rsp_o,

    output alarm_vec_t alarm_o
);

  localparam int unsigned NUM_SLOTS = CFG.num_key_slots;
  localparam int unsigned DEPTH = NUM_SLOTS * SLOT_WORDS;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned SLOT_COUNT_W = SLOT_ID_W + 1;

  typedef logic [ADDR_W-1:0] ram_addr_t;

  // RAM ACCESS
  logic                         engine_active;
  logic                         engine_issue;
  logic                         engine_write;
  part_id_t                     engine_part;
  slot_id_t                     engine_slot;
  logic       [SLOT_WORD_W-1:0] engine_word;
  logic                         engine_fail;
  key_rsp_t                     response;
  logic                         response_engine;
  logic                         engine_in_flight;
  logic                         ram_enable;
  logic                         ram_write;
  slot_id_t                     ram_slot;
  logic       [SLOT_WORD_W-1:0] ram_word;
  host_word_t                   ram_wdata;
  host_word_t                   ram_rdata;

  srg_keystore_access #(
      .CFG      (CFG),
      .key_req_t(key_req_t),
      .key_rsp_t(key_rsp_t)
  ) u_access (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .phase_i           (phase_i),
      .core_req_i        (core_req_i),
      .core_rsp_o        (core_rsp_o),
      .shared_req_i      (shared_req_i),
      .shared_gnt_o      (shared_gnt_o),
      .shared_rsp_o      (shared_rsp_o),
      .owner_i           (owner_i),
      .engine_active_i   (engine_active),
      .engine_issue_i    (engine_issue),
      .engine_write_i    (engine_write),
      .engine_part_i     (engine_part),
      .engine_slot_i     (engine_slot),
      .engine_word_i     (engine_word),
      .engine_fail_i     (engine_fail),
      .response_o        (response),
      .response_engine_o (response_engine),
      .engine_in_flight_o(engine_in_flight),
      .ram_enable_o      (ram_enable),
      .ram_write_o       (ram_write),
      .ram_slot_o        (ram_slot),
      .ram_word_o        (ram_word),
      .ram_wdata_o       (ram_wdata),
      .ram_rdata_i       (ram_rdata),
      .alarm_o           (alarm_o)
  );

  srg_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(HOST_WORD_W)
  ) u_ram (
      .clk_i  (clk_i),
      .en_i   (ram_enable),
      .we_i   (ram_write),
      .addr_i (ram_addr_t'({ram_slot, ram_word})),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // RECORD TABLE AND CLAIMS
  slot_id_t                    request_slot;
  key_claim_e                  request_claim;
  key_length_t                 claim_length;
  logic                        lookup_overlap;
  logic        [NUM_SLOTS-1:0] live;
  logic        [NUM_SLOTS-1:0] record_live;
  key_length_t [NUM_SLOTS-1:0] length;
  logic                        grant;
  logic                        grant_void;
  key_claim_e                  grant_claim;
  slot_id_t                    grant_slot;
  key_length_t                 grant_length;
  logic                        install;
  logic                        install_sets_valid;
  slot_id_t                    install_slot;
  key_length_t                 install_length;
  slot_id_t                    cover_header;
  key_length_t                 header_length;
  logic                        header_live;
  logic                        mark_free_at;
  logic                        owner_mark;
  logic                        mark_holds;
  logic                        owner_marked;
  logic                        owner_has;
  slot_id_t                    owner_record;
  logic                        owner_record_free;
  logic                        owner_record_pending;
  logic        [NUM_SLOTS-1:0] owner_here;
  logic                        job_first_free;
  logic                        job_first_claimed;
  logic                        engine_running;
  logic                        engine_holds;
  slot_id_t                    engine_record;
  logic                        record_free_at;
  logic        [NUM_SLOTS-1:0] engine_here;
  slot_id_t                    zero_first;
  key_length_t                 zero_length;
  logic                        zero_taken;
  logic                        find_clears;
  logic                        write_clears;
  logic                        accept_owner;

  srg_keystore_records #(
      .CFG             (CFG),
      .key_install_t   (key_install_t),
      .key_use_t       (key_use_t),
      .key_lookup_req_t(key_lookup_req_t),
      .key_lookup_t    (key_lookup_t)
  ) u_records (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .owner_i               (owner_i),
      .key_valid_o           (key_valid_o),
      .key_writing_o         (key_writing_o),
      .key_quiet_o           (key_quiet_o),
      .lookup_i              (lookup_i),
      .lookup_o              (lookup_o),
      .request_slot_o        (request_slot),
      .request_claim_o       (request_claim),
      .claim_length_o        (claim_length),
      .lookup_overlap_i      (lookup_overlap),
      .check_release_i       (check_release_i),
      .done_release_i        (done_release_i),
      .install_i             (install_i),
      .part_clear_i          (part_clear_i),
      .kg_claim_i            (kg_claim_i),
      .kg_free_i             (kg_free_i),
      .kg_quiet_o            (kg_quiet_o),
      .live_o                (live),
      .record_live_o         (record_live),
      .length_o              (length),
      .grant_o               (grant),
      .grant_void_o          (grant_void),
      .grant_claim_o         (grant_claim),
      .grant_slot_o          (grant_slot),
      .grant_length_o        (grant_length),
      .install_o             (install),
      .install_sets_valid_o  (install_sets_valid),
      .install_slot_o        (install_slot),
      .install_length_o      (install_length),
      .owner_zero_valid_i    (owner_zero_req_i.valid),
      .owner_zero_first_i    (owner_zero_req_i.first),
      .cover_header_i        (cover_header),
      .header_length_o       (header_length),
      .header_live_o         (header_live),
      .mark_free_at_o        (mark_free_at),
      .owner_mark_i          (owner_mark),
      .mark_holds_i          (mark_holds),
      .owner_record_i        (owner_record),
      .owner_record_free_o   (owner_record_free),
      .owner_record_pending_o(owner_record_pending),
      .owner_here_i          (owner_here),
      .job_first_i           (job_zero_req_i.first),
      .job_first_free_o      (job_first_free),
      .job_first_claimed_o   (job_first_claimed),
      .engine_running_i      (engine_running),
      .engine_holds_i        (engine_holds),
      .record_i              (engine_record),
      .record_free_at_o      (record_free_at),
      .engine_here_i         (engine_here),
      .zero_first_i          (zero_first),
      .zero_length_i         (zero_length),
      .zero_taken_i          (zero_taken),
      .find_clears_i         (find_clears),
      .write_clears_i        (write_clears),
      .engine_slot_i         (engine_slot)
  );

  // RECORD OVERLAP
  srg_keystore_overlap #(
      .CFG(CFG)
  ) u_overlap (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .ask_slot_i          (lookup_i.slot),
      .ask_length_i        (lookup_i.length),
      .claim_slot_i        (request_slot),
      .claim_i             (request_claim),
      .claim_length_i      (claim_length),
      .live_i              (live),
      .length_i            (length),
      .grant_i             (grant),
      .grant_void_i        (grant_void),
      .grant_claim_i       (grant_claim),
      .grant_slot_i        (grant_slot),
      .grant_length_i      (grant_length),
      .install_i           (install),
      .install_sets_valid_i(install_sets_valid),
      .install_slot_i      (install_slot),
      .install_length_i    (install_length),
      .arriving_slot_i     (install_i.slot),
      .arriving_length_i   (install_i.length),
      .lookup_overlap_o    (lookup_overlap)
  );

  // OWNER-CHANGE SEARCH
  srg_keystore_search #(
      .CFG(CFG)
  ) u_search (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .owner_zero_valid_i(owner_zero_req_i.valid),
      .owner_zero_first_i(owner_zero_req_i.first),
      .accept_owner_i    (accept_owner),
      .record_live_i     (record_live),
      .cover_header_o    (cover_header),
      .header_length_i   (header_length),
      .header_live_i     (header_live),
      .owner_mark_o      (owner_mark),
      .mark_holds_o      (mark_holds),
      .owner_marked_o    (owner_marked),
      .owner_has_o       (owner_has),
      .owner_record_o    (owner_record),
      .owner_here_o      (owner_here)
  );

  // ZEROIZATION ENGINE
  srg_keystore_engine #(
      .CFG           (CFG),
      .key_rsp_t     (key_rsp_t),
      .key_zero_req_t(key_zero_req_t),
      .key_zero_rsp_t(key_zero_rsp_t)
  ) u_engine (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .phase_i               (phase_i),
      .job_zero_req_i        (job_zero_req_i),
      .job_zero_ready_o      (job_zero_ready_o),
      .job_zero_rsp_o        (job_zero_rsp_o),
      .owner_zero_req_i      (owner_zero_req_i),
      .owner_zero_ready_o    (owner_zero_ready_o),
      .owner_zero_rsp_o      (owner_zero_rsp_o),
      .accept_owner_o        (accept_owner),
      .owner_mark_i          (owner_mark),
      .mark_holds_i          (mark_holds),
      .owner_marked_i        (owner_marked),
      .owner_has_i           (owner_has),
      .owner_record_i        (owner_record),
      .record_free_at_i      (record_free_at),
      .owner_record_free_i   (owner_record_free),
      .owner_record_pending_i(owner_record_pending),
      .mark_free_at_i        (mark_free_at),
      .job_first_free_i      (job_first_free),
      .job_first_claimed_i   (job_first_claimed),
      .quiet_i               (key_quiet_o),
      .writing_i             (key_writing_o),
      .engine_active_o       (engine_active),
      .engine_issue_o        (engine_issue),
      .engine_write_o        (engine_write),
      .engine_part_o         (engine_part),
      .engine_slot_o         (engine_slot),
      .engine_word_o         (engine_word),
      .engine_fail_o         (engine_fail),
      .response_i            (response),
      .response_engine_i     (response_engine),
      .engine_in_flight_i    (engine_in_flight),
      .engine_running_o      (engine_running),
      .engine_holds_o        (engine_holds),
      .record_o              (engine_record),
      .engine_here_o         (engine_here),
      .zero_first_o          (zero_first),
      .zero_length_o         (zero_length),
      .zero_taken_o          (zero_taken),
      .find_clears_o         (find_clears),
      .write_clears_o        (write_clears)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // no counted user reads a record that holds a slot the engine writes
  function automatic logic users_over(slot_id_t slot);
    logic found;
    found = 1'b0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      found |= !key_quiet_o[s] && slot >= slot_id_t'(s)
          && {1'b0, slot} < SLOT_COUNT_W'(s) + SLOT_COUNT_W'(length[s]);
    end
    return found;
  endfunction

  a_engine_spares_users :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    engine_issue && engine_write |-> !users_over(
      engine_slot
  ));
`endif

endmodule
