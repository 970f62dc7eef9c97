// Key generator: one context per partition, the step executor and the sub-job issue.
module srg_keygen
  import srg_pkg::*;
  import srg_core_pkg::*;
  import srg_keygen_pkg::*;
#(
    parameter srg_cfg_t CFG = SRG_DEFAULT_CFG,
    parameter type req_t = kg_req_t,
    parameter type sub_t = kg_sub_t,
    parameter type sub_end_t = kg_sub_end_t,
    parameter type div_req_t = srg_divstep_pkg::div_req_t,
    parameter type div_rsp_t = srg_divstep_pkg::div_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // requests from the scheduler
    input  logic                          req_valid_i,
    input  req_t                          req_i,
    output logic [CFG.num_partitions-1:0] free_o,

    // sub-jobs to the scheduler and their ends
    output logic     sub_valid_o,
    input  logic     sub_ready_i,
    output sub_t     sub_o,
    input  logic     sub_end_valid_i,
    input  sub_end_t sub_end_i,

    // key store, shared phase
    output key_req_t     key_req_o,
    input  logic         key_gnt_i,
    input  key_rsp_t     key_rsp_i,
    output key_install_t install_o,
    input  logic         install_ready_i,

    // no job uses the context's record any more
    input logic [CFG.num_partitions-1:0] record_quiet_i,

    // entropy
    input  logic       entropy_valid_i,
    output logic       entropy_ready_o,
    input  host_word_t entropy_word_i,
    input  logic       entropy_fail_i,

    // partitions
    input  logic       [CFG.num_partitions-1:0] part_reset_i,
    output logic       [CFG.num_partitions-1:0] part_idle_o,
    output alarm_vec_t                          alarm_o
);

  localparam int unsigned NumParts = CFG.num_partitions;
  localparam int unsigned PartW = clog2_min1(NumParts);
  localparam int unsigned Sizes = CFG.max_operand_bits / HOST_WORD_W + 1;  // indexed by n / 64
  localparam int unsigned SizeW = $clog2(Sizes);
  localparam int unsigned Curves = 5;  // indexed by curve code

  // COST TABLES
  // Sub-job costs come from the core's cost function, evaluated for every size at elaboration.
  typedef cost_t [Sizes-1:0] size_costs_t;
  typedef cost_t [Curves-1:0] curve_costs_t;

  function automatic size_costs_t rsa_costs(opcode_e opcode);
    size_costs_t table_value;
    for (int unsigned index = 0; index < Sizes; index++) begin
      table_value[index] = op_cost(CFG, opcode, size_bits_t'(index * HOST_WORD_W), '0, HALF_NONE);
    end
    return table_value;
  endfunction

  function automatic curve_costs_t ecc_costs();
    curve_costs_t table_value;
    for (int unsigned curve = 0; curve < Curves; curve++) begin
      table_value[curve] =
          op_cost(CFG, OP_KG_ECC_PUBLIC, curve_bits(curve_e'(curve)), '0, HALF_NONE);
    end
    return table_value;
  endfunction

  localparam size_costs_t RoundCost = rsa_costs(OP_KG_MR_ROUND);
  localparam size_costs_t PrepCost = rsa_costs(OP_KG_RSA_PREP);
  localparam curve_costs_t PublicCost = ecc_costs();

  // CONTEXTS
  typedef struct packed {
    logic active;
    logic reset;  // partition reset seen, ends with no completion
    logic completed;  // the final sub-job has ended, its completion is out
    logic out;  // a sub-job is with the scheduler
    logic installing;  // the record waits for its install
    logic rsa;
    curve_e curve;
    logic [JOB_ID_W-1:0] job_id;
    size_bits_t size_bits;
    slot_id_t base;
    logic [KEY_LEN_W-1:0] length;
    exponent_t exponent;
    kg_step_e step;
    logic prime;
    logic swap;  // q came out above p
    kg_draw_t draw;  // progress of a draw that waits for entropy
    logic [3:0] rounds;  // rounds passed by the current candidate
    status_e status;
    cost_t carried;
  } context_t;

  context_t [NumParts-1:0] context_q;

  function automatic logic exec_step(kg_step_e step);
    return step inside {STEP_CLEAR, STEP_DRAW, STEP_SIEVE, STEP_INVERT, STEP_EXACT, STEP_SWAP,
                        STEP_QINV, STEP_HEADER, STEP_ZERO};
  endfunction

  function automatic logic issue_step(kg_step_e step);
    return step inside {STEP_ROUNDS, STEP_FINAL, STEP_FINISH};
  endfunction

  // first request after last, in ring order
  function automatic logic [PartW-1:0] ring_first(logic [NumParts-1:0] request,
                                                  logic [PartW-1:0] last);
    logic [PartW-1:0] pick = '0;
    for (int offset = NumParts; offset >= 1; offset--) begin
      int index = int'(last) + offset;
      if (index >= NumParts) begin
        index -= NumParts;
      end
      if (request[index]) begin
        pick = PartW'(index);
      end
    end
    return pick;
  endfunction

  // STEP EXECUTOR
  // Contexts take turns in ring order, one step each. A draw is offered only while the entropy
  // FIFO has a word (or the health latch is set), so no step waits for entropy.
  logic        [NumParts-1:0] exec_want;
  logic                       exec_start;
  logic        [   PartW-1:0] exec_pick;
  logic        [   PartW-1:0] exec_part_q;
  logic        [   PartW-1:0] exec_last_q;
  kg_ticket_t                 ticket;
  logic                       exec_busy;
  logic                       exec_done;
  kg_outcome_e                exec_outcome;
  logic                       exec_above;
  kg_draw_t                   exec_draw;

  // The first write of a record waits until the jobs that used its old key have ended.
  for (genvar part = 0; part < NumParts; part++) begin : g_exec_want
    assign exec_want[part] = context_q[part].active && exec_step(
        context_q[part].step
    ) && !context_q[part].out && !(context_q[part].reset && context_q[part].step != STEP_ZERO) &&
        (context_q[part].step != STEP_DRAW || entropy_valid_i || entropy_fail_i) &&
        !(context_q[part].step == STEP_CLEAR && !record_quiet_i[part]);
  end

  assign exec_start = !exec_busy && exec_want != '0;
  assign exec_pick  = ring_first(exec_want, exec_last_q);

  always_comb begin
    // verilator lint_off UNUSEDSIGNAL
    context_t picked;  // some fields only
    // verilator lint_on UNUSEDSIGNAL
    picked = context_q[exec_pick];
    ticket = '{
        part: part_id_t'(exec_pick),
        step: picked.step,
        rsa: picked.rsa,
        curve: picked.curve,
        size_bits: picked.size_bits,
        base: picked.base,
        length: picked.length,
        exponent: picked.exponent,
        prime: picked.prime,
        swap: picked.swap,
        draw: picked.draw
    };
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exec_part_q <= '0;
      exec_last_q <= PartW'(NumParts - 1);
    end else if (exec_start) begin
      exec_part_q <= exec_pick;
      exec_last_q <= exec_pick;
    end
  end

  srg_keygen_exec #(
      .CFG      (CFG),
      .div_req_t(div_req_t),
      .div_rsp_t(div_rsp_t)
  ) u_exec (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (exec_start),
      .ticket_i       (ticket),
      .abort_i        (context_q[exec_part_q].reset),
      .busy_o         (exec_busy),
      .done_o         (exec_done),
      .outcome_o      (exec_outcome),
      .above_o        (exec_above),
      .draw_o         (exec_draw),
      .key_req_o      (key_req_o),
      .key_gnt_i      (key_gnt_i),
      .key_rsp_i      (key_rsp_i),
      .entropy_valid_i(entropy_valid_i),
      .entropy_ready_o(entropy_ready_o),
      .entropy_word_i (entropy_word_i),
      .entropy_fail_i (entropy_fail_i)
  );

  // SUB-JOB ISSUE
  logic [NumParts-1:0] issue_want;
  logic [   PartW-1:0] issue_pick;
  logic [   PartW-1:0] issue_last_q;
  logic                sub_valid_q;
  sub_t                sub_q;
  logic [   PartW-1:0] sub_part_q;
  sub_t                sub_next;
  logic                sub_taken;

  for (genvar part = 0; part < NumParts; part++) begin : g_issue_want
    assign issue_want[part] = context_q[part].active && issue_step(
        context_q[part].step
    ) && !context_q[part].out && !context_q[part].reset && !context_q[part].installing &&
        !(sub_valid_q && sub_part_q == PartW'(part));
  end

  assign issue_pick = ring_first(issue_want, issue_last_q);
  assign sub_taken  = sub_valid_q && sub_ready_i;

  always_comb begin
    // verilator lint_off UNUSEDSIGNAL
    context_t picked;  // some fields only
    // verilator lint_on UNUSEDSIGNAL
    logic [SizeW-1:0] size_index;
    picked = context_q[issue_pick];
    size_index = SizeW'(picked.size_bits >> 6);
    sub_next = '0;
    sub_next.job.part = part_id_t'(issue_pick);
    sub_next.job.job_id = picked.job_id;
    sub_next.job.key_slot = picked.base;
    sub_next.job.size_bits = picked.size_bits;
    sub_next.job.curve = picked.rsa ? CURVE_NONE : picked.curve;
    sub_next.carried = picked.carried;
    unique case (picked.step)
      STEP_ROUNDS: begin
        sub_next.job.opcode = OP_KG_MR_ROUND;
        sub_next.job.exp_bits = size_bits_t'(picked.prime);
        sub_next.job.cost = RoundCost[size_index];
      end
      STEP_FINAL: begin
        sub_next.last = 1'b1;
        if (picked.rsa) begin
          sub_next.job.opcode = OP_KG_RSA_PREP;
          sub_next.job.cost   = PrepCost[size_index];
        end else begin
          sub_next.job.opcode = OP_KG_ECC_PUBLIC;
          sub_next.job.cost   = PublicCost[picked.curve[2:0]];
        end
      end
      default: begin
        sub_next.job.opcode = picked.rsa ? OP_RSA_KEYGEN : OP_ECC_KEYGEN;
        sub_next.last = 1'b1;
        sub_next.finish = 1'b1;
        sub_next.status = picked.status;
      end
    endcase
    sub_next.job.entropy_words =
        sub_entropy_words(sub_next.job.opcode, picked.size_bits, picked.curve);
  end

  // The offer is held until the scheduler takes it, also across a partition reset, which the
  // scheduler then reports back as an aborted end.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sub_valid_q  <= 1'b0;
      sub_q        <= '0;
      sub_part_q   <= '0;
      issue_last_q <= PartW'(NumParts - 1);
    end else if (!sub_valid_q || sub_taken) begin
      sub_valid_q <= issue_want != '0 && !sub_taken;
      if (issue_want != '0 && !sub_taken) begin
        sub_q <= sub_next;
        sub_part_q <= issue_pick;
        issue_last_q <= issue_pick;
      end
    end
  end

  assign sub_valid_o = sub_valid_q;
  assign sub_o = sub_q;

  // CONTEXT UPDATE
  logic [   PartW-1:0] request_part;
  logic                request_take;
  logic [   PartW-1:0] end_part;
  logic [NumParts-1:0] install_want;
  logic                install_take;
  logic [   PartW-1:0] install_part;
  logic                zero_fault;

  assign request_part = PartW'(req_i.job.part);
  assign request_take = req_valid_i && !context_q[request_part].active;
  assign end_part = PartW'(sub_end_i.part);

  for (genvar part = 0; part < NumParts; part++) begin : g_install_want
    assign install_want[part] = context_q[part].installing && !context_q[part].reset;
  end

  // lowest partition first; installs are rare and take one cycle
  always_comb begin
    install_part = '0;
    for (int part = NumParts - 1; part >= 0; part--) begin
      if (install_want[part]) begin
        install_part = PartW'(part);
      end
    end
  end

  assign install_take = install_want != '0 && install_ready_i;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      context_q  <= '0;
      zero_fault <= 1'b0;
    end else begin
      zero_fault <= 1'b0;
      for (int part = 0; part < NumParts; part++) begin
        context_t context_value;
        context_value = context_q[part];

        // new request; e must be odd and at least 3
        if (request_take && request_part == PartW'(part)) begin
          logic exponent_ok;
          exponent_ok = req_i.exponent[0] && req_i.exponent >= exponent_t'(3);
          context_value = '0;
          context_value.active = 1'b1;
          context_value.rsa = req_i.job.opcode == OP_RSA_KEYGEN;
          context_value.curve = req_i.job.curve;
          context_value.job_id = req_i.job.job_id;
          context_value.size_bits = req_i.job.size_bits;
          context_value.base = req_i.job.key_slot;
          context_value.exponent = req_i.exponent;
          context_value.length = (req_i.job.opcode == OP_RSA_KEYGEN) ?
              rsa_record_slots(req_i.job.size_bits) : ecc_record_slots(req_i.job.curve);
          context_value.status = ST_OK;
          context_value.step = STEP_CLEAR;
          if (req_i.job.opcode == OP_RSA_KEYGEN && !exponent_ok) begin
            context_value.status = ST_KEY_INVALID;
            context_value.step   = STEP_FINISH;
          end
        end

        // executor step ends
        if (exec_done && exec_part_q == PartW'(part)) begin
          if (exec_outcome == OUT_NEXT || exec_outcome == OUT_FAULT) begin
            unique case (context_value.step)
              STEP_CLEAR:  context_value.step = STEP_DRAW;
              STEP_DRAW: begin
                context_value.step = context_value.rsa ? STEP_SIEVE : STEP_FINAL;
                context_value.draw = '0;
              end
              STEP_SIEVE: begin
                context_value.step = STEP_INVERT;
                context_value.swap = exec_above;
              end
              STEP_INVERT: begin
                context_value.step   = STEP_ROUNDS;
                context_value.rounds = '0;
              end
              STEP_EXACT: begin
                context_value.step  = context_value.prime ? STEP_SWAP : STEP_DRAW;
                context_value.prime = 1'b1;
              end
              STEP_SWAP:   context_value.step = STEP_QINV;
              STEP_QINV:   context_value.step = STEP_HEADER;
              STEP_HEADER: context_value.step = STEP_FINAL;
              default: begin
                // zeroization done
                if (exec_outcome == OUT_FAULT) begin
                  context_value.status = ST_FAULT;
                end
                if (context_value.reset || context_value.completed) begin
                  context_value.active = 1'b0;
                  context_value.step   = STEP_IDLE;
                end else begin
                  context_value.step = STEP_FINISH;
                end
              end
            endcase
          end else if (exec_outcome == OUT_REJECT) begin
            context_value.step = STEP_DRAW;
            context_value.draw = '0;
          end else if (exec_outcome == OUT_YIELD) begin
            context_value.draw = exec_draw;
          end else begin
            if (context_value.status == ST_OK) begin
              unique case (exec_outcome)
                OUT_ENTROPY: context_value.status = ST_ENTROPY;
                OUT_SLOT: context_value.status = ST_KEY_SLOT;
                OUT_INVALID: context_value.status = ST_KEY_INVALID;
                default: ;
              endcase
            end
            context_value.step = STEP_ZERO;
          end
        end

        // sub-job handed over and ended
        if (sub_taken && sub_part_q == PartW'(part)) begin
          context_value.out = 1'b1;
        end

        if (sub_end_valid_i && end_part == PartW'(part) && context_value.out) begin
          context_value.out = 1'b0;
          context_value.carried = context_value.carried + sub_end_i.used;
          unique case (context_value.step)
            STEP_ROUNDS: begin
              if (sub_end_i.aborted) begin
                context_value.step = STEP_ZERO;
              end else if (sub_end_i.status == ST_ENTROPY) begin
                context_value.status = ST_ENTROPY;
                context_value.step   = STEP_ZERO;
              end else if (sub_end_i.status == ST_OK && sub_end_i.result == RESULT_PASS) begin
                context_value.rounds = context_value.rounds + 1'b1;
                if (context_value.rounds == mr_rounds(context_value.size_bits >> 1)) begin
                  context_value.step = STEP_EXACT;
                end
              end else begin
                context_value.step = STEP_DRAW;
              end
            end
            STEP_FINAL: begin
              context_value.completed = 1'b1;
              if (sub_end_i.status == ST_OK && !sub_end_i.aborted && !context_value.reset) begin
                context_value.installing = 1'b1;
              end else begin
                context_value.step = STEP_ZERO;
              end
            end
            default: begin
              context_value.active = 1'b0;
              context_value.step   = STEP_IDLE;
            end
          endcase
        end
        if (install_take && install_part == PartW'(part)) begin
          context_value.installing = 1'b0;
          context_value.active = 1'b0;
          context_value.step = STEP_IDLE;
        end

        // partition reset: steps that wait on nothing go straight to zeroization
        if (context_value.active && part_reset_i[part]) begin
          context_value.reset = 1'b1;
          context_value.installing = 1'b0;
        end

        if (context_value.active && context_value.reset && !context_value.out
            && context_value.step != STEP_ZERO && !(sub_valid_q && sub_part_q == PartW'(part))
            && !(exec_busy && !exec_done && exec_part_q == PartW'(part))) begin
          context_value.step = STEP_ZERO;
        end

        context_q[part] <= context_value;
      end

      if (exec_done && exec_outcome == OUT_FAULT) begin
        zero_fault <= 1'b1;
      end
    end
  end

  // INSTALL AND STATUS
  // The context stays busy until its install is taken, so the base and length still hold.
  always_comb begin
    // verilator lint_off UNUSEDSIGNAL
    context_t installed;  // some fields only
    // verilator lint_on UNUSEDSIGNAL
    installed = context_q[install_part];
    install_o = '0;
    install_o.valid = install_want != '0;
    install_o.part = part_id_t'(install_part);
    install_o.slot = installed.base;
    install_o.kind = installed.rsa ? KEY_KIND_RSA : curve_kind(installed.curve);
    install_o.length = installed.length;
  end

  // ZEROIZATION ALARM
  logic [PartW-1:0] fault_part_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_part_q <= '0;
    end else if (exec_done) begin
      fault_part_q <= exec_part_q;
    end
  end

  always_comb begin
    alarm_o = '0;
    alarm_o[ALARM_ZEROIZE][part_id_t'(fault_part_q)] = zero_fault;
  end

  for (genvar part = 0; part < NumParts; part++) begin : g_status
    assign free_o[part] = !context_q[part].active;
    assign part_idle_o[part] = !context_q[part].active;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  request_to_free_context :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_valid_i |-> !context_q[request_part].active)
  else $error("generation request for partition %0d, whose context is busy", req_i.job.part);

  // verilog_format: off
  sub_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sub_valid_o && !sub_ready_i |=> sub_valid_o && $stable(sub_o))
  else $error("sub-job offer changed before it was taken");
  // verilog_format: on

  end_of_sub_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sub_end_valid_i |-> context_q[end_part].out)
  else $error("sub-job end for partition %0d, which has none out", sub_end_i.part);

  one_sub_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sub_taken |-> !context_q[sub_part_q].out)
  else $error("second sub-job out for partition %0d", sub_part_q);
`endif

endmodule
