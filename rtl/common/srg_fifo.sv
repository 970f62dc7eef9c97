// Synchronous FIFO in flops.
module srg_fifo #(
    parameter type T = logic [63:0],
    parameter int unsigned DEPTH = 4
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       flush_i,
    input  logic                       in_valid_i,
    output logic                       in_ready_o,
    input  T                           in_data_i,
    output logic                       out_valid_o,
    input  logic                       out_ready_i,
    output T                           out_data_o,
    output logic [$clog2(DEPTH+1)-1:0] count_o
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);

  T                   storage     [DEPTH];
  logic [  PTR_W-1:0] write_ptr_q;
  logic [  PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic               push;
  logic               pop;
  logic               full;
  logic               empty;

  assign full  = count_q == COUNT_W'(DEPTH);
  assign empty = count_q == '0;
  assign push  = in_valid_i && !full;
  assign pop   = out_ready_i && !empty;

  // POINTERS AND COUNT
  // A full FIFO refuses a push even while it pops, so in_ready_o does not depend on out_ready_i.
  // A flush drops a push of the same cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else if (flush_i) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= (write_ptr_q == LAST) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= (read_ptr_q == LAST) ? '0 : read_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (push && !flush_i) begin
      storage[write_ptr_q] <= in_data_i;
    end
  end

  assign in_ready_o = !full;
  assign out_valid_o = !empty;
  assign out_data_o = storage[read_ptr_q];
  assign count_o = count_q;

  // ASSERTIONS
  no_push_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i && in_ready_o |-> !full);

  no_pop_when_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o && out_ready_i |-> !empty);

  count_in_bounds :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) <= DEPTH);

  count_follows_handshakes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !flush_i |=> count_q == $past(
      count_q
  ) + COUNT_W'($past(
      push
  )) - COUNT_W'($past(
      pop
  )));

  flush_empties :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |=> empty);

  output_held_until_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i && !flush_i |=> out_valid_o && $stable(
      out_data_o
  ));

  pointers_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(write_ptr_q) < DEPTH && 32'(read_ptr_q) < DEPTH);

endmodule
