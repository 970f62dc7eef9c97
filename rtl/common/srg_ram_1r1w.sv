// RAM with one read and one write port, on SG13G2 two-port macros above 4,096 bits.
module srg_ram_1r1w #(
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

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam bit MACRO_SIZED = DEPTH * WIDTH > FLOP_MAX_BITS;

  // MACRO CHOICE
  // Two-port macros that have a model in rtl/common/macros. The cheapest tiling by area is used.
  typedef enum int unsigned {
    TP_256X32,
    TP_512X32,
    TP_1024X32,
    TP_64X32,
    TP_COUNT
  } macro_e;

  function automatic int unsigned macro_depth(macro_e macro);
    case (macro)
      TP_256X32: return 256;
      TP_512X32: return 512;
      TP_64X32:  return 64;
      default:   return 1024;
    endcase
  endfunction

  // square microns, from the macro datasheets
  function automatic int unsigned macro_area(macro_e macro);
    case (macro)
      TP_256X32: return 96267;
      TP_512X32: return 150651;
      TP_64X32:  return 52621;
      default:   return 264168;
    endcase
  endfunction

  function automatic int unsigned tiling_area(macro_e macro);
    int unsigned rows = (DEPTH + macro_depth(macro) - 1) / macro_depth(macro);
    int unsigned columns = (WIDTH + 31) / 32;
    return rows * columns * macro_area(macro);
  endfunction

  function automatic macro_e cheapest_macro();
    macro_e best = TP_256X32;
    for (int unsigned index = 1; index < TP_COUNT; index++) begin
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
    // A read of the word being written returns the old data.
    logic [WIDTH-1:0] memory  [DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        memory[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_q <= memory[raddr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros

    // MACRO TILES
    // Port A of every macro writes and port B reads. Rows split the depth, columns the width.
    localparam macro_e MACRO = cheapest_macro();
    localparam int unsigned MACRO_DEPTH = macro_depth(MACRO);
    localparam int unsigned MACRO_WIDTH = 32;
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;

    logic [MACRO_ADDR_W-1:0] macro_raddr;
    logic [MACRO_ADDR_W-1:0] macro_waddr;
    logic [ROW_W-1:0] read_row;
    logic [ROW_W-1:0] write_row;
    logic [ROW_W-1:0] read_row_q;
    logic [PADDED_W-1:0] padded_wdata;
    logic [PADDED_W-1:0] padded_mask;
    logic [PADDED_W-1:0] row_rdata[2**ROW_W];

    if (ADDR_W > MACRO_ADDR_W) begin : g_rows
      assign macro_raddr = raddr_i[MACRO_ADDR_W-1:0];
      assign macro_waddr = waddr_i[MACRO_ADDR_W-1:0];
      assign read_row = ROW_W'(raddr_i[ADDR_W-1:MACRO_ADDR_W]);
      assign write_row = ROW_W'(waddr_i[ADDR_W-1:MACRO_ADDR_W]);
    end else begin : g_one_row
      assign macro_raddr = MACRO_ADDR_W'(raddr_i);
      assign macro_waddr = MACRO_ADDR_W'(waddr_i);
      assign read_row = '0;
      assign write_row = '0;
    end

    assign padded_wdata = PADDED_W'(wdata_i);
    assign padded_mask  = PADDED_W'({WIDTH{1'b1}});

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_row_q <= read_row;
      end
    end

    assign rdata_o = row_rdata[read_row_q][WIDTH-1:0];

    // Row numbers past the last row never read, and give zero.
    for (genvar row_index = ROWS; row_index < 2 ** ROW_W; row_index++) begin : g_empty_row
      assign row_rdata[row_index] = '0;
    end

    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row
      logic read_select;
      logic write_select;

      assign read_select  = re_i && read_row == ROW_W'(row_index);
      assign write_select = we_i && write_row == ROW_W'(row_index);

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        logic [MACRO_WIDTH-1:0] din;
        logic [MACRO_WIDTH-1:0] mask;
        logic [MACRO_WIDTH-1:0] dout;
        logic [MACRO_WIDTH-1:0] unused_dout;  // port A never reads

        assign din = padded_wdata[column*MACRO_WIDTH+:MACRO_WIDTH];
        assign mask = padded_mask[column*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rdata[row_index][column*MACRO_WIDTH+:MACRO_WIDTH] = dout;

        // BIST ports tied off as in srg_ram_sp, A_DLY and B_DLY tied high. The 64-word macro has
        // no bit mask, which is not needed since every write is a whole word.
        case (MACRO)
          TP_256X32: begin : g_256x32
            RM_IHPSG13_2P_256x32_c2_bm_bist u_macro (
                .A_CLK      (clk_i),
                .A_MEN      (write_select),
                .A_WEN      (1'b1),
                .A_REN      (1'b0),
                .A_ADDR     (macro_waddr),
                .A_DIN      (din),
                .A_DLY      (1'b1),
                .A_DOUT     (unused_dout),
                .A_BM       (mask),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0),
                .B_CLK      (clk_i),
                .B_MEN      (read_select),
                .B_WEN      (1'b0),
                .B_REN      (1'b1),
                .B_ADDR     (macro_raddr),
                .B_DIN      ('0),
                .B_DLY      (1'b1),
                .B_DOUT     (dout),
                .B_BM       ('0),
                .B_BIST_CLK (1'b0),
                .B_BIST_EN  (1'b0),
                .B_BIST_MEN (1'b0),
                .B_BIST_WEN (1'b0),
                .B_BIST_REN (1'b0),
                .B_BIST_ADDR('0),
                .B_BIST_DIN ('0),
                .B_BIST_BM  ('0)
            );
          end
          TP_512X32: begin : g_512x32
            RM_IHPSG13_2P_512x32_c2_bm_bist u_macro (
                .A_CLK      (clk_i),
                .A_MEN      (write_select),
                .A_WEN      (1'b1),
                .A_REN      (1'b0),
                .A_ADDR     (macro_waddr),
                .A_DIN      (din),
                .A_DLY      (1'b1),
                .A_DOUT     (unused_dout),
                .A_BM       (mask),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0),
                .B_CLK      (clk_i),
                .B_MEN      (read_select),
                .B_WEN      (1'b0),
                .B_REN      (1'b1),
                .B_ADDR     (macro_raddr),
                .B_DIN      ('0),
                .B_DLY      (1'b1),
                .B_DOUT     (dout),
                .B_BM       ('0),
                .B_BIST_CLK (1'b0),
                .B_BIST_EN  (1'b0),
                .B_BIST_MEN (1'b0),
                .B_BIST_WEN (1'b0),
                .B_BIST_REN (1'b0),
                .B_BIST_ADDR('0),
                .B_BIST_DIN ('0),
                .B_BIST_BM  ('0)
            );
          end
          TP_64X32: begin : g_64x32
            logic unused_mask;
            assign unused_mask = ^mask;

            RM_IHPSG13_2P_64x32_c2 u_macro (
                .A_CLK (clk_i),
                .A_MEN (write_select),
                .A_WEN (1'b1),
                .A_REN (1'b0),
                .A_ADDR(macro_waddr),
                .A_DIN (din),
                .A_DLY (1'b1),
                .A_DOUT(unused_dout),
                .B_CLK (clk_i),
                .B_MEN (read_select),
                .B_WEN (1'b0),
                .B_REN (1'b1),
                .B_ADDR(macro_raddr),
                .B_DIN ('0),
                .B_DLY (1'b1),
                .B_DOUT(dout)
            );
          end
          default:
          begin : g_1024x32
            RM_IHPSG13_2P_1024x32_c2_bm_bist u_macro (
                .A_CLK      (clk_i),
                .A_MEN      (write_select),
                .A_WEN      (1'b1),
                .A_REN      (1'b0),
                .A_ADDR     (macro_waddr),
                .A_DIN      (din),
                .A_DLY      (1'b1),
                .A_DOUT     (unused_dout),
                .A_BM       (mask),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0),
                .B_CLK      (clk_i),
                .B_MEN      (read_select),
                .B_WEN      (1'b0),
                .B_REN      (1'b1),
                .B_ADDR     (macro_raddr),
                .B_DIN      ('0),
                .B_DLY      (1'b1),
                .B_DOUT     (dout),
                .B_BM       ('0),
                .B_BIST_CLK (1'b0),
                .B_BIST_EN  (1'b0),
                .B_BIST_MEN (1'b0),
                .B_BIST_WEN (1'b0),
                .B_BIST_REN (1'b0),
                .B_BIST_ADDR('0),
                .B_BIST_DIN ('0),
                .B_BIST_BM  ('0)
            );
          end
        endcase
      end
    end

  end

  // ASSERTIONS
  if (DEPTH < 2) begin : g_depth_check
    $error("srg_ram_1r1w needs DEPTH of 2 or more");
  end

  read_address_in_range :
  assert property (@(posedge clk_i) re_i |-> 32'(raddr_i) < DEPTH)
  else $error("read address %0d beyond DEPTH %0d", raddr_i, DEPTH);

  write_address_in_range :
  assert property (@(posedge clk_i) we_i |-> 32'(waddr_i) < DEPTH)
  else $error("write address %0d beyond DEPTH %0d", waddr_i, DEPTH);

  read_address_known :
  assert property (@(posedge clk_i) re_i |-> !$isunknown(raddr_i))
  else $error("unknown read address");

  write_address_known :
  assert property (@(posedge clk_i) we_i |-> !$isunknown(waddr_i))
  else $error("unknown write address");

  // The two-port macros have no collision handling, so a read of the word being written must not
  // be relied on at any size that maps to them, with or without SRG_SRAM_MACROS.
  if (MACRO_SIZED) begin : g_collision_check
    no_read_write_collision :
    assert property (@(posedge clk_i) !(re_i && we_i && raddr_i == waddr_i))
    else $error("read and write of address %0d in one cycle", raddr_i);
  end

endmodule
