// Cover points of the key record states that claims find, bound into srg_keystore.
module srg_keystore_cover
  import srg_pkg::*;
#(
    parameter srg_cfg_t CFG = SRG_DEFAULT_CFG
) (
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input key_lookup_req_t                         lookup_i,
    input key_lookup_t                             lookup_o,
    input logic            [CFG.num_key_slots-1:0] key_quiet_o
);

  typedef enum logic [2:0] {
    RECORD_NOT_OWNED,
    RECORD_INVALID,
    RECORD_FREE,
    RECORD_IN_USE,
    RECORD_WRITING,
    RECORD_ZEROIZING
  } record_state_e;

  // The lookup answers one cycle after the key store registers its request.
  covergroup cg_key_record with function sample (key_claim_e claim, record_state_e state);
    claim: coverpoint claim {
      bins user = {KEY_CLAIM_USE}; bins writer = {KEY_CLAIM_WRITE}; bins zeroize = {KEY_CLAIM_ZERO};
    }
    state: coverpoint state {
      bins not_owned = {RECORD_NOT_OWNED};
      bins invalid = {RECORD_INVALID};
      bins free = {RECORD_FREE};
      bins in_use = {RECORD_IN_USE};
      bins writing = {RECORD_WRITING};
      bins zeroizing = {RECORD_ZEROIZING};
    }
    claim_x_state: cross claim, state;
  endgroup

  cg_key_record  key_record = new;
  logic          asked_q;
  key_claim_e    claim_q;
  logic          quiet_q;
  record_state_e state;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asked_q <= 1'b0;
      claim_q <= KEY_CLAIM_NONE;
      quiet_q <= 1'b1;
    end else begin
      asked_q <= lookup_i.valid;
      claim_q <= lookup_i.claim;
      quiet_q <= key_quiet_o[lookup_i.slot];
    end
  end

  always_comb begin
    if (!lookup_o.owned) state = RECORD_NOT_OWNED;
    else if (lookup_o.busy) state = RECORD_ZEROIZING;
    else if (lookup_o.writing) state = RECORD_WRITING;
    else if (!lookup_o.valid) state = RECORD_INVALID;
    else if (!quiet_q) state = RECORD_IN_USE;
    else state = RECORD_FREE;
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && asked_q && claim_q != KEY_CLAIM_NONE) begin
      key_record.sample(claim_q, state);
    end
  end

endmodule

bind srg_keystore srg_keystore_cover #(
    .CFG(CFG)
) u_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .lookup_i   (u_records.request_q),
    .lookup_o   (lookup_o),
    .key_quiet_o(key_quiet_o)
);
