// Single-port RAM, on SG13G2 SRAM macros above 4,096 bits.
module srg_ram_sp #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk_i,
    input  logic                     en_i,
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] addr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    output logic [        WIDTH-1:0] rdata_o
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam bit MACRO_SIZED = DEPTH * WIDTH > FLOP_MAX_BITS;

  // MACRO CHOICE
  // Macros that have a model in rtl/common/macros. The cheapest tiling by area is used.
  typedef enum int unsigned {
    SP_256X32,
    SP_512X32,
    SP_1024X32,
    SP_2048X64,
    SP_COUNT
  } macro_e;

  function automatic int unsigned macro_depth(macro_e macro);
    case (macro)
      SP_256X32: return 256;
      SP_512X32: return 512;
      SP_1024X32: return 1024;
      default: return 2048;
    endcase
  endfunction

  function automatic int unsigned macro_width(macro_e macro);
    case (macro)
      SP_2048X64: return 64;
      default: return 32;
    endcase
  endfunction

  // square microns, from the macro datasheets
  function automatic int unsigned macro_area(macro_e macro);
    case (macro)
      SP_256X32: return 49489;
      SP_512X32: return 79720;
      SP_1024X32: return 140183;
      default: return 491634;
    endcase
  endfunction

  function automatic int unsigned tiling_area(macro_e macro);
    int unsigned rows = (DEPTH + macro_depth(macro) - 1) / macro_depth(macro);
    int unsigned columns = (WIDTH + macro_width(macro) - 1) / macro_width(macro);
    return rows * columns * macro_area(macro);
  endfunction

  function automatic macro_e cheapest_macro();
    macro_e best = SP_256X32;
    for (int unsigned index = 1; index < SP_COUNT; index++) begin
      if (tiling_area(macro_e'(index)) < tiling_area(best)) begin
        best = macro_e'(index);
      end
    end
    return best;
  endfunction

`ifdef SRG_SRAM_MACROS
  localparam bit MACRO_BUILD = 1'b1;
`else
  localparam bit MACRO_BUILD = 1'b0;
`endif
  localparam bit USE_MACROS = MACRO_BUILD && MACRO_SIZED;

  if (!USE_MACROS) begin : g_flops

    // FLOP ARRAY
    logic [WIDTH-1:0] memory  [DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        if (we_i) begin
          memory[addr_i] <= wdata_i;
        end else begin
          rdata_q <= memory[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros

    // MACRO TILES
    // Rows split the depth, columns the width. Unused top bits of the last column are masked off.
    localparam macro_e MACRO = cheapest_macro();
    localparam int unsigned MACRO_DEPTH = macro_depth(MACRO);
    localparam int unsigned MACRO_WIDTH = macro_width(MACRO);
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;

    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [ROW_W-1:0] row;
    logic [ROW_W-1:0] read_row_q;
    logic [PADDED_W-1:0] padded_wdata;
    logic [PADDED_W-1:0] padded_mask;
    logic [PADDED_W-1:0] row_rdata[2**ROW_W];

    if (ADDR_W > MACRO_ADDR_W) begin : g_rows
      assign macro_addr = addr_i[MACRO_ADDR_W-1:0];
      assign row = ROW_W'(addr_i[ADDR_W-1:MACRO_ADDR_W]);
    end else begin : g_one_row
      assign macro_addr = MACRO_ADDR_W'(addr_i);
      assign row = '0;
    end

    assign padded_wdata = PADDED_W'(wdata_i);
    assign padded_mask  = PADDED_W'({WIDTH{1'b1}});

    // The read data of a row holds until that row reads again, so the row of the last read
    // picks the output.
    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) begin
        read_row_q <= row;
      end
    end

    assign rdata_o = row_rdata[read_row_q][WIDTH-1:0];

    // Row numbers past the last row never read, and give zero.
    for (genvar row_index = ROWS; row_index < 2 ** ROW_W; row_index++) begin : g_empty_row
      assign row_rdata[row_index] = '0;
    end

    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row
      logic select;

      assign select = en_i && row == ROW_W'(row_index);

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        logic [MACRO_WIDTH-1:0] din;
        logic [MACRO_WIDTH-1:0] mask;
        logic [MACRO_WIDTH-1:0] dout;

        assign din = padded_wdata[column*MACRO_WIDTH+:MACRO_WIDTH];
        assign mask = padded_mask[column*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rdata[row_index][column*MACRO_WIDTH+:MACRO_WIDTH] = dout;

        // The design has no memory BIST. The BIST port is tied off with BIST_EN low, which keeps
        // the functional port selected, and its clock is tied low so it adds no clock load.
        // A_DLY must be tied high by the datasheet.
        case (MACRO)
          SP_256X32: begin : g_256x32
            RM_IHPSG13_1P_256x32_c2_bm_bist u_macro (
                .A_CLK      (clk_i),
                .A_MEN      (select),
                .A_WEN      (we_i),
                .A_REN      (!we_i),
                .A_ADDR     (macro_addr),
                .A_DIN      (din),
                .A_DLY      (1'b1),
                .A_DOUT     (dout),
                .A_BM       (mask),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0)
            );
          end
          SP_512X32: begin : g_512x32
            RM_IHPSG13_1P_512x32_c2_bm_bist u_macro (
                .A_CLK      (clk_i),
                .A_MEN      (select),
                .A_WEN      (we_i),
                .A_REN      (!we_i),
                .A_ADDR     (macro_addr),
                .A_DIN      (din),
                .A_DLY      (1'b1),
                .A_DOUT     (dout),
                .A_BM       (mask),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0)
            );
          end
          SP_1024X32: begin : g_1024x32
            RM_IHPSG13_1P_1024x32_c2_bm_bist u_macro (
                .A_CLK      (clk_i),
                .A_MEN      (select),
                .A_WEN      (we_i),
                .A_REN      (!we_i),
                .A_ADDR     (macro_addr),
                .A_DIN      (din),
                .A_DLY      (1'b1),
                .A_DOUT     (dout),
                .A_BM       (mask),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0)
            );
          end
          default:
          begin : g_2048x64
            RM_IHPSG13_1P_2048x64_c2_bm_bist u_macro (
                .A_CLK      (clk_i),
                .A_MEN      (select),
                .A_WEN      (we_i),
                .A_REN      (!we_i),
                .A_ADDR     (macro_addr),
                .A_DIN      (din),
                .A_DLY      (1'b1),
                .A_DOUT     (dout),
                .A_BM       (mask),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0)
            );
          end
        endcase
      end
    end

  end

  // ASSERTIONS
  if (DEPTH < 2) begin : g_depth_check
    $error("srg_ram_sp needs DEPTH of 2 or more");
  end

  address_in_range :
  assert property (@(posedge clk_i) en_i |-> 32'(addr_i) < DEPTH)
  else $error("address %0d beyond DEPTH %0d", addr_i, DEPTH);

  controls_known :
  assert property (@(posedge clk_i) en_i |-> !$isunknown({we_i, addr_i}))
  else $error("unknown write enable or address");

endmodule
