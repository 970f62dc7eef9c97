// Behavioral stand-in for the two-port RAM wrapper in the stage proofs, free of the wrapper's SVA.
module srg_ram_1r1w
  import srg_pkg::*;
#(
    parameter int unsigned DEPTH = 512,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk_i,
    input  logic                     re_i,
    input  logic [$clog2(DEPTH)-1:0] raddr_i,
    output logic [        WIDTH-1:0] rdata_o,
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] waddr_i,
    input  logic [        WIDTH-1:0] wdata_i
);

  // Host words read back as any word the solver picks, as host memory gives them.
  if (WIDTH == HOST_WORD_W) begin : g_host_words
    (* anyseq *) logic [WIDTH-1:0] host_word;

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_o <= host_word;
      end
    end
  end else begin : g_memory
    // Packed, so the proofs can state invariants over every word.
    logic [DEPTH-1:0][WIDTH-1:0] memory;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        memory[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_o <= memory[raddr_i];
      end
    end
  end

endmodule
