// Simulation model of the SRAM macro RM_IHPSG13_2P_64x32_c2, which has no bit mask and no BIST port.
module RM_IHPSG13_2P_64x32_c2 (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 5:0] A_ADDR,
    input  logic [31:0] A_DIN,
    input  logic        A_DLY,
    output logic [31:0] A_DOUT,
    input  logic        B_CLK,
    input  logic        B_MEN,
    input  logic        B_WEN,
    input  logic        B_REN,
    input  logic [ 5:0] B_ADDR,
    input  logic [31:0] B_DIN,
    input  logic        B_DLY,
    output logic [31:0] B_DOUT
);

  // A write always writes the whole word.
  srg_sram_2p_model #(
      .ADDR_W(6),
      .DATA_W(32)
  ) u_model (
      .A_CLK      (A_CLK),
      .A_MEN      (A_MEN),
      .A_WEN      (A_WEN),
      .A_REN      (A_REN),
      .A_ADDR     (A_ADDR),
      .A_DIN      (A_DIN),
      .A_DLY      (A_DLY),
      .A_DOUT     (A_DOUT),
      .A_BM       ('1),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR('0),
      .A_BIST_DIN ('0),
      .A_BIST_BM  ('0),
      .B_CLK      (B_CLK),
      .B_MEN      (B_MEN),
      .B_WEN      (B_WEN),
      .B_REN      (B_REN),
      .B_ADDR     (B_ADDR),
      .B_DIN      (B_DIN),
      .B_DLY      (B_DLY),
      .B_DOUT     (B_DOUT),
      .B_BM       ('1),
      .B_BIST_CLK (1'b0),
      .B_BIST_EN  (1'b0),
      .B_BIST_MEN (1'b0),
      .B_BIST_WEN (1'b0),
      .B_BIST_REN (1'b0),
      .B_BIST_ADDR('0),
      .B_BIST_DIN ('0),
      .B_BIST_BM  ('0)
  );

endmodule
