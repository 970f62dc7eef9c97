// Behavioural model of the IHP SG13G2 two-port SRAM macros with bit mask and BIST ports.
module srg_sram_2p_model #(
    parameter int unsigned ADDR_W = 9,
    parameter int unsigned DATA_W = 32
) (
    input  logic              A_CLK,
    input  logic              A_MEN,
    input  logic              A_WEN,
    input  logic              A_REN,
    input  logic [ADDR_W-1:0] A_ADDR,
    input  logic [DATA_W-1:0] A_DIN,
    input  logic              A_DLY,
    output logic [DATA_W-1:0] A_DOUT,
    input  logic [DATA_W-1:0] A_BM,
    input  logic              A_BIST_CLK,
    input  logic              A_BIST_EN,
    input  logic              A_BIST_MEN,
    input  logic              A_BIST_WEN,
    input  logic              A_BIST_REN,
    input  logic [ADDR_W-1:0] A_BIST_ADDR,
    input  logic [DATA_W-1:0] A_BIST_DIN,
    input  logic [DATA_W-1:0] A_BIST_BM,
    input  logic              B_CLK,
    input  logic              B_MEN,
    input  logic              B_WEN,
    input  logic              B_REN,
    input  logic [ADDR_W-1:0] B_ADDR,
    input  logic [DATA_W-1:0] B_DIN,
    input  logic              B_DLY,
    output logic [DATA_W-1:0] B_DOUT,
    input  logic [DATA_W-1:0] B_BM,
    input  logic              B_BIST_CLK,
    input  logic              B_BIST_EN,
    input  logic              B_BIST_MEN,
    input  logic              B_BIST_WEN,
    input  logic              B_BIST_REN,
    input  logic [ADDR_W-1:0] B_BIST_ADDR,
    input  logic [DATA_W-1:0] B_BIST_DIN,
    input  logic [DATA_W-1:0] B_BIST_BM
);

  localparam int unsigned WORDS = 2 ** ADDR_W;

  logic [DATA_W-1:0] memory       [WORDS];
  logic [DATA_W-1:0] a_dout_q;
  logic [DATA_W-1:0] b_dout_q;
  logic [DATA_W-1:0] a_merged;
  logic [DATA_W-1:0] b_merged;
  logic              a_access;
  logic              b_access;
  logic              a_writes;
  logic              b_writes;
  logic              same_address;
  logic [DATA_W-1:0] garbage_q;

  assign a_access = A_MEN && !A_BIST_EN;
  assign b_access = B_MEN && !B_BIST_EN;
  assign a_writes = a_access && A_WEN;
  assign b_writes = b_access && B_WEN;
  assign a_merged = (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
  assign b_merged = (memory[B_ADDR] & ~B_BM) | (B_DIN & B_BM);

  assign same_address = a_access && b_access && A_ADDR == B_ADDR;

  // COLLISIONS
  // The macro has no conflict handling. A read that meets a write of the other port on its address
  // returns garbage, and two writes leave garbage in the word, so a design that relies on either
  // fails here. Synthesis never builds the model, but reads it, so it sees no random source.
`ifdef SYNTHESIS
  assign garbage_q = '0;
`else
  always_ff @(posedge A_CLK) begin
    garbage_q <= DATA_W'({4{$urandom}});
  end
`endif

  // ACCESS
  // The wrappers run both ports on one clock, so the model does too and leaves B_CLK unread.
  always_ff @(posedge A_CLK) begin
    if (a_writes && b_writes && same_address) begin
      memory[A_ADDR] <= garbage_q;
    end else begin
      if (a_writes) begin
        memory[A_ADDR] <= a_merged;
      end
      if (b_writes) begin
        memory[B_ADDR] <= b_merged;
      end
    end

    if (a_writes && A_REN) begin
      a_dout_q <= a_merged;
    end else if (a_access && A_REN) begin
      a_dout_q <= (b_writes && same_address) ? garbage_q : memory[A_ADDR];
    end

    if (b_writes && B_REN) begin
      b_dout_q <= b_merged;
    end else if (b_access && B_REN) begin
      b_dout_q <= (a_writes && same_address) ? garbage_q : memory[B_ADDR];
    end
  end

  assign A_DOUT = a_dout_q;
  assign B_DOUT = b_dout_q;

  // ASSERTIONS
  dly_tied_high :
  assert property (@(posedge A_CLK) (A_MEN || B_MEN) |-> A_DLY === 1'b1 && B_DLY === 1'b1)
  else $error("A_DLY and B_DLY must be tied to 1");

  bist_tied_off :
  assert property (@(posedge A_CLK)
      (A_MEN || B_MEN) |-> {A_BIST_EN, A_BIST_MEN, B_BIST_EN, B_BIST_MEN} === 4'b0000)
  else $error("BIST port is active during a functional access");

  a_controls_known :
  assert property (@(posedge A_CLK) A_MEN |-> !$isunknown({A_WEN, A_REN, A_ADDR}))
  else $error("unknown control or address on port A");

  b_controls_known :
  assert property (@(posedge B_CLK) B_MEN |-> !$isunknown({B_WEN, B_REN, B_ADDR}))
  else $error("unknown control or address on port B");

  logic unused_bist;
  assign unused_bist = ^{B_CLK, A_BIST_CLK, A_BIST_WEN, A_BIST_REN, A_BIST_ADDR, A_BIST_DIN, A_BIST_BM,
                         B_BIST_CLK, B_BIST_WEN, B_BIST_REN, B_BIST_ADDR, B_BIST_DIN, B_BIST_BM};

endmodule
