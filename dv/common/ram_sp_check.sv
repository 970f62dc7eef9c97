// Random check of one srg_ram_sp instance against an array model.
module ram_sp_check #(
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned CYCLES = 3000
) (
    input  logic clk_i,
    output int   errors_o,
    output logic done_o
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;
  logic [ WIDTH-1:0] model    [DEPTH];
  logic [ WIDTH-1:0] expected;
  logic              checking;

  srg_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk_i  (clk_i),
      .en_i   (en),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    return WIDTH'({$urandom, $urandom, $urandom, $urandom});
  endfunction

  // Addresses near the ends of macro rows are drawn more often.
  function automatic logic [ADDR_W-1:0] random_address();
    int unsigned choice = $urandom_range(0, 3);
    int unsigned value = $urandom_range(0, DEPTH - 1);
    if (choice == 0) value = (value | 255) < DEPTH ? (value | 255) : DEPTH - 1;
    if (choice == 1) value = value & ~32'd255;
    return ADDR_W'(value);
  endfunction

  initial begin
    errors_o = 0;
    done_o = 1'b0;
    checking = 1'b0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    expected = '0;

    // FILL
    for (int unsigned index = 0; index < DEPTH; index++) begin
      @(negedge clk_i);
      en = 1'b1;
      we = 1'b1;
      addr = ADDR_W'(index);
      wdata = random_word();
      model[index] = wdata;
    end

    // RANDOM TRAFFIC
    // Read data must appear on the cycle after the read and hold through idle cycles and writes.
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk_i);
      if (checking && rdata !== expected) begin
        errors_o++;
        $error("ram_sp %0dx%0d: read data %h, expected %h", DEPTH, WIDTH, rdata, expected);
      end
      en = $urandom_range(0, 9) < 7;
      we = $urandom_range(0, 1) == 1;
      addr = random_address();
      wdata = random_word();
      if (en && we) begin
        model[addr] = wdata;
      end else if (en) begin
        expected = model[addr];
        checking = 1'b1;
      end
    end

    @(negedge clk_i);
    en = 1'b0;
    @(negedge clk_i);
    if (checking && rdata !== expected) begin
      errors_o++;
      $error("ram_sp %0dx%0d: last read data %h, expected %h", DEPTH, WIDTH, rdata, expected);
    end
    done_o = 1'b1;
  end

endmodule
