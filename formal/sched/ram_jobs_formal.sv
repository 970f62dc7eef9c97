// Job RAM stand-in that returns any allowed job of the partition whose queue is read.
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
    // verilator lint_off UNUSEDSIGNAL
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] waddr_i,
    input  logic [        WIDTH-1:0] wdata_i
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned QueueW = 3;  // eight jobs a partition

  // The solver picks the job. Only its partition follows from the address, which keeps every
  // queue's jobs in their own partition without a memory in the model.
  always_ff @(posedge clk_i) begin
    if (re_i) begin
      job_t job;
      job = sched_formal.ram_job_i;
      job.part = part_id_t'(raddr_i >> QueueW);
      rdata_o <= WIDTH'(job);
    end
  end

endmodule
