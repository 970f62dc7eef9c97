// Per-partition queues of staged jobs with a head register for each partition.
module srg_sched_queue
  import srg_pkg::*;
#(
    parameter srg_cfg_t CFG = SRG_DEFAULT_CFG
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic job_valid_i,
    output logic job_ready_o,
    input  job_t job_i,

    input  logic [CFG.num_partitions-1:0] flush_i,
    input  logic [CFG.num_partitions-1:0] pop_i,
    output logic [CFG.num_partitions-1:0] head_valid_o,
    output job_t [CFG.num_partitions-1:0] head_o,
    output logic [CFG.num_partitions-1:0] arrive_idle_o,  // job arrived at an empty queue
    output logic [CFG.num_partitions-1:0] busy_o
);

  localparam int unsigned NumParts = CFG.num_partitions;
  localparam int unsigned QueueDepth = 8;  // largest quota
  localparam int unsigned PtrW = $clog2(QueueDepth);
  localparam int unsigned CountW = PtrW + 1;
  localparam int unsigned PartW = clog2_min1(NumParts);
  localparam int unsigned RamDepth = NumParts * QueueDepth;
  localparam int unsigned RamAddrW = $clog2(RamDepth);
  localparam int unsigned JobW = $bits(job_t);

  // QUEUE STATE
  logic [NumParts-1:0][  PtrW-1:0] wr_ptr_q;
  logic [NumParts-1:0][  PtrW-1:0] rd_ptr_q;
  logic [NumParts-1:0][CountW-1:0] count_q;
  logic [NumParts-1:0]             head_valid_q;
  job_t [NumParts-1:0]             head_q;
  logic [NumParts-1:0]             fill_pending_q;  // RAM read in flight for the head

  logic [   PartW-1:0]             job_part;
  logic                            part_in_range;
  logic                            accept;
  logic                            to_head;
  logic                            to_ram;

  assign job_part = PartW'(job_i.part);
  assign part_in_range = 32'(job_i.part) < NumParts;
  assign job_ready_o = rst_ni && (!part_in_range || count_q[job_part] < CountW'(QueueDepth));
  assign accept = job_valid_i && job_ready_o && part_in_range && !flush_i[job_part];

  // An arriving job goes straight to an empty head, so a light partition sees no RAM latency.
  assign to_head = accept && !head_valid_q[job_part] && count_q[job_part] == '0
                   && !fill_pending_q[job_part];
  assign to_ram = accept && !to_head;

  // HEAD REFILL
  logic [NumParts-1:0] fill_need;
  logic                fill_go;
  logic [   PartW-1:0] fill_part;
  logic [   PartW-1:0] fill_part_q;
  logic                fill_valid_q;

  for (genvar part = 0; part < NumParts; part++) begin : g_need
    assign fill_need[part] = (!head_valid_q[part] || pop_i[part]) && count_q[part] != '0
                             && !fill_pending_q[part] && !flush_i[part];
  end

  always_comb begin
    fill_go   = 1'b0;
    fill_part = '0;
    for (int part = NumParts - 1; part >= 0; part--) begin
      if (fill_need[part]) begin
        fill_go   = 1'b1;
        fill_part = PartW'(part);
      end
    end
  end

  // JOB RAM
  job_t                ram_rdata;
  logic [    JobW-1:0] ram_rdata_bits;
  logic [RamAddrW-1:0] ram_waddr;
  logic [RamAddrW-1:0] ram_raddr;

  if (NumParts > 1) begin : g_addr_multi
    assign ram_waddr = {job_part, wr_ptr_q[job_part]};
    assign ram_raddr = {fill_part, rd_ptr_q[fill_part]};
  end else begin : g_addr_single
    assign ram_waddr = wr_ptr_q[0];
    assign ram_raddr = rd_ptr_q[0];
  end

  srg_ram_1r1w #(
      .DEPTH(RamDepth),
      .WIDTH(JobW)
  ) u_jobs (
      .clk_i  (clk_i),
      .re_i   (fill_go),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata_bits),
      .we_i   (to_ram),
      .waddr_i(ram_waddr),
      .wdata_i(job_i)
  );

  assign ram_rdata = job_t'(ram_rdata_bits);

  // POINTERS AND HEADS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q <= '0;
      head_valid_q <= '0;
      fill_pending_q <= '0;
      fill_valid_q <= 1'b0;
      fill_part_q <= '0;
    end else begin
      fill_valid_q <= fill_go;
      fill_part_q  <= fill_part;

      for (int part = 0; part < NumParts; part++) begin
        logic push;
        logic take;

        push = to_ram && job_part == PartW'(part);
        take = fill_go && fill_part == PartW'(part);

        if (flush_i[part]) begin
          wr_ptr_q[part] <= '0;
          rd_ptr_q[part] <= '0;
          count_q[part] <= '0;
          head_valid_q[part] <= 1'b0;
          fill_pending_q[part] <= 1'b0;
        end else begin
          if (push) begin
            wr_ptr_q[part] <= wr_ptr_q[part] + 1'b1;
          end
          if (take) begin
            rd_ptr_q[part] <= rd_ptr_q[part] + 1'b1;
          end
          count_q[part] <= count_q[part] + CountW'(push) - CountW'(take);

          if (take) begin
            fill_pending_q[part] <= 1'b1;
          end else if (fill_valid_q && fill_part_q == PartW'(part)) begin
            fill_pending_q[part] <= 1'b0;
          end

          if (fill_valid_q && fill_part_q == PartW'(part) && fill_pending_q[part]) begin
            head_valid_q[part] <= 1'b1;
          end else if (to_head && job_part == PartW'(part)) begin
            head_valid_q[part] <= 1'b1;
          end else if (pop_i[part]) begin
            head_valid_q[part] <= 1'b0;
          end
        end
      end
    end
  end

  // Head contents are data, loaded only together with a valid bit.
  always_ff @(posedge clk_i) begin
    for (int part = 0; part < NumParts; part++) begin
      if (fill_valid_q && fill_part_q == PartW'(part) && fill_pending_q[part]) begin
        head_q[part] <= ram_rdata;
      end else if (to_head && job_part == PartW'(part)) begin
        head_q[part] <= job_i;
      end
    end
  end

  assign head_valid_o = head_valid_q;
  assign head_o = head_q;

  for (genvar part = 0; part < NumParts; part++) begin : g_status
    assign arrive_idle_o[part] = to_head && job_part == PartW'(part);
    assign busy_o[part] = head_valid_q[part] || count_q[part] != '0 || fill_pending_q[part];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  job_part_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_valid_i |-> part_in_range)
  else $error("job for partition %0d beyond the build", job_i.part);

  // verilog_format: off
  job_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   job_valid_i && !job_ready_o |=> job_valid_i && $stable(job_i))
  else $error("staged job changed before it was taken");
  // verilog_format: on

  for (genvar part = 0; part < NumParts; part++) begin : g_checks
    count_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_q[part] <= CountW'(QueueDepth))
    else $error("queue %0d overflow", part);

    pop_of_valid_head :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i[part] |-> head_valid_q[part])
    else $error("pop of an empty head in partition %0d", part);
  end
`endif

endmodule
