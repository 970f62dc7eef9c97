// Random check of one srg_ram_1r1w instance against an array model.
module ram_1r1w_check #(
    parameter int unsigned DEPTH  = 512,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned CYCLES = 3000
) (
    input  logic clk_i,
    output int   errors_o,
    output logic done_o
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam bit COLLISIONS_ALLOWED = DEPTH * WIDTH <= 4096;

  logic              re;
  logic              we;
  logic [ADDR_W-1:0] raddr;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;
  logic [ WIDTH-1:0] model      [DEPTH];
  logic [ WIDTH-1:0] expected;
  logic              checking;
  int                collisions;

  srg_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk_i  (clk_i),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    return WIDTH'({$urandom, $urandom, $urandom, $urandom});
  endfunction

  initial begin
    errors_o = 0;
    done_o = 1'b0;
    checking = 1'b0;
    collisions = 0;
    re = 1'b0;
    we = 1'b0;
    raddr = '0;
    waddr = '0;
    wdata = '0;
    expected = '0;

    // FILL
    for (int unsigned index = 0; index < DEPTH; index++) begin
      @(negedge clk_i);
      we = 1'b1;
      waddr = ADDR_W'(index);
      wdata = random_word();
      model[index] = wdata;
    end

    // RANDOM TRAFFIC
    // A read of the word written in the same cycle returns the old data, and is only drawn where
    // the array stays in flops.
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk_i);
      if (checking && rdata !== expected) begin
        errors_o++;
        $error("ram_1r1w %0dx%0d: read data %h, expected %h", DEPTH, WIDTH, rdata, expected);
      end
      re = $urandom_range(0, 9) < 7;
      we = $urandom_range(0, 9) < 6;
      raddr = ADDR_W'($urandom_range(0, DEPTH - 1));
      waddr = ADDR_W'($urandom_range(0, DEPTH - 1));
      if (COLLISIONS_ALLOWED && $urandom_range(0, 3) == 0) begin
        waddr = raddr;
      end
      if (!COLLISIONS_ALLOWED && re && we && raddr == waddr) begin
        waddr = ADDR_W'((32'(waddr) + 1) % DEPTH);
      end
      wdata = random_word();
      if (re) begin
        expected = model[raddr];
        checking = 1'b1;
      end
      if (re && we && raddr == waddr) begin
        collisions++;
      end
      if (we) begin
        model[waddr] = wdata;
      end
    end

    @(negedge clk_i);
    re = 1'b0;
    we = 1'b0;
    @(negedge clk_i);
    if (checking && rdata !== expected) begin
      errors_o++;
      $error("ram_1r1w %0dx%0d: last read data %h, expected %h", DEPTH, WIDTH, rdata, expected);
    end
    if (COLLISIONS_ALLOWED && collisions == 0) begin
      errors_o++;
      $error("ram_1r1w %0dx%0d: no read met a write", DEPTH, WIDTH);
    end
    done_o = 1'b1;
  end

endmodule
