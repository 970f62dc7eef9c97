// Waiting key-generation sub-jobs, one per partition, request hand-over and end reports.
module srg_sched_sub
  import srg_pkg::*;
  import srg_keygen_pkg::*;
#(
    parameter srg_cfg_t CFG = SRG_DEFAULT_CFG,
    parameter type sub_t = kg_sub_t,
    parameter type sub_end_t = kg_sub_end_t
) (
    input logic clk_i,
    input logic rst_ni,

    // sub-jobs from the key generator, taken only while load_i is high
    input  logic                          load_i,
    input  logic                          sub_valid_i,
    output logic                          sub_ready_o,
    input  sub_t                          sub_i,
    output logic [CFG.num_partitions-1:0] valid_o,
    output sub_t [CFG.num_partitions-1:0] sub_o,
    output logic [CFG.num_partitions-1:0] arrive_o,
    output logic [CFG.num_partitions-1:0] busy_o,
    input  logic [CFG.num_partitions-1:0] take_i,
    input  logic [CFG.num_partitions-1:0] part_reset_i,

    // finish records
    output logic                                      finish_valid_o,
    output logic [clog2_min1(CFG.num_partitions)-1:0] finish_part_o,
    input  logic                                      finish_go_i,

    // generation requests at the queue heads
    input  logic [CFG.num_partitions-1:0] head_valid_i,
    input  job_t [CFG.num_partitions-1:0] head_i,
    input  logic [CFG.num_partitions-1:0] queue_busy_i,
    input  logic [CFG.num_partitions-1:0] kg_free_i,
    output logic                          kg_req_valid_o,
    output job_t                          kg_req_o,
    output logic [CFG.num_partitions-1:0] kg_pop_o,

    // ends of sub-jobs that reached the end path (reject or core report)
    input  logic     report_valid_i,
    input  sub_end_t report_i,
    output logic     sub_end_valid_o,
    output sub_end_t sub_end_o
);

  localparam int unsigned NumParts = CFG.num_partitions;
  localparam int unsigned PartW = clog2_min1(NumParts);

  function automatic logic [PartW-1:0] lowest_part(logic [NumParts-1:0] request);
    logic [PartW-1:0] pick = '0;
    for (int part = NumParts - 1; part >= 0; part--) begin
      if (request[part]) begin
        pick = PartW'(part);
      end
    end
    return pick;
  endfunction

  // SLOTS
  logic [NumParts-1:0] valid_q;
  sub_t [NumParts-1:0] sub_q;
  logic [NumParts-1:0] flush_q;  // dropped by a partition reset, end not yet reported
  logic [   PartW-1:0] sub_part;
  logic                accept;

  assign sub_part = PartW'(sub_i.job.part);
  assign sub_ready_o = rst_ni && load_i && !valid_q[sub_part] && !flush_q[sub_part];
  assign accept = sub_valid_i && sub_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      flush_q <= '0;
    end else begin
      for (int part = 0; part < NumParts; part++) begin
        if (take_i[part]) begin
          valid_q[part] <= 1'b0;
        end else if (valid_q[part] && part_reset_i[part]) begin
          valid_q[part] <= 1'b0;
          flush_q[part] <= 1'b1;
        end else if (accept && sub_part == PartW'(part)) begin
          valid_q[part] <= 1'b1;
        end
      end
      if (!report_valid_i && !finish_go_i && flush_q != '0) begin
        flush_q[lowest_part(flush_q)] <= 1'b0;
      end
    end
  end

  // Slot contents are data, loaded only together with a valid bit.
  always_ff @(posedge clk_i) begin
    if (accept) begin
      sub_q[sub_part] <= sub_i;
    end
  end

  for (genvar part = 0; part < NumParts; part++) begin : g_slot
    assign arrive_o[part] = accept && sub_part == PartW'(part) && !queue_busy_i[part];
    assign busy_o[part]   = valid_q[part] || flush_q[part];
  end

  assign valid_o = valid_q;
  assign sub_o   = sub_q;

  // FINISH RECORDS
  logic [NumParts-1:0] finish_ready;

  for (genvar part = 0; part < NumParts; part++) begin : g_finish
    assign finish_ready[part] = valid_q[part] && sub_q[part].finish;
  end

  assign finish_valid_o = finish_ready != '0;
  assign finish_part_o  = lowest_part(finish_ready);

  // GENERATION REQUESTS
  // A request at the head of its queue goes to its partition's context as soon as the context is
  // free. It takes no core and no charge.
  logic [NumParts-1:0] kg_candidates;
  logic [   PartW-1:0] kg_part;

  for (genvar part = 0; part < NumParts; part++) begin : g_kg_candidates
    assign kg_candidates[part] = head_valid_i[part] && !valid_q[part] && is_keygen(
        head_i[part].opcode
    ) && kg_free_i[part] && !part_reset_i[part];
  end

  assign kg_part = lowest_part(kg_candidates);
  assign kg_req_valid_o = kg_candidates != '0;
  assign kg_req_o = head_i[kg_part];

  always_comb begin
    kg_pop_o = '0;
    kg_pop_o[kg_part] = kg_req_valid_o;
  end

  // END REPORTS
  // Every sub-job taken in gets exactly one end report back: at its core's report, at an entropy
  // reject, at its finish, or as aborted when a partition reset drops it before dispatch.
  // verilator lint_off UNUSEDSIGNAL
  sub_t finish_record;  // some fields only
  // verilator lint_on UNUSEDSIGNAL

  assign finish_record = sub_q[finish_part_o];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sub_end_valid_o <= 1'b0;
      sub_end_o <= '0;
    end else begin
      sub_end_valid_o <= 1'b0;
      if (report_valid_i) begin
        sub_end_valid_o <= 1'b1;
        sub_end_o <= report_i;
      end else if (finish_go_i) begin
        sub_end_valid_o <= 1'b1;
        sub_end_o <= '{
            part: finish_record.job.part,
            status: finish_record.status,
            result: RESULT_NONE,
            used: '0,
            aborted: part_reset_i[finish_part_o]
        };
      end else if (flush_q != '0) begin
        sub_end_valid_o <= 1'b1;
        sub_end_o <= '{
            part: part_id_t'(lowest_part(flush_q)),
            status: ST_OK,
            result: RESULT_NONE,
            used: '0,
            aborted: 1'b1
        };
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  one_report :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(report_valid_i && finish_go_i))
  else $error("two sub-job ends in one cycle");

  finish_of_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) finish_go_i |-> finish_valid_o)
  else $error("finish record taken while none waits");

  // The ready stage may reject a job for entropy in the cycle it is handed over, so a request
  // must never ask for words.
  request_without_entropy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    kg_req_valid_o |-> kg_req_o.entropy_words == '0)
  else $error("key-generation request handed over with entropy words");

  for (genvar part = 0; part < NumParts; part++) begin : g_checks
    take_of_waiting :
    assert property (@(posedge clk_i) disable iff (!rst_ni) take_i[part] |-> valid_q[part])
    else $error("sub-job of partition %0d taken while none waits", part);
  end
`endif

endmodule
