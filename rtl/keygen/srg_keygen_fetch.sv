// Holds a generation request while its e is read from staging on the shared frame phase.
module srg_keygen_fetch
  import srg_pkg::*;
  import srg_keygen_pkg::*;
#(
    parameter srg_cfg_t CFG = SRG_DEFAULT_CFG,
    parameter type req_t = kg_req_t,
    parameter type stage_req_t = srg_pkg::stage_req_t,
    parameter type stage_rsp_t = srg_pkg::stage_rsp_t,
    parameter type stage_release_t = srg_pkg::stage_release_t
) (
    input logic clk_i,
    input logic rst_ni,

    input frame_phase_t frame_phase_i,

    // scheduler side
    input  logic                          job_valid_i,
    input  job_t                          job_i,
    output logic [CFG.num_partitions-1:0] free_o,

    // key generator side
    input  logic [CFG.num_partitions-1:0] free_i,
    output logic                          req_valid_o,
    output req_t                          req_o,

    // staging
    output stage_req_t     stage_req_o,
    input  stage_rsp_t     stage_rsp_i,
    output stage_release_t stage_release_o,

    input  logic [CFG.num_partitions-1:0] part_reset_i,
    output logic [CFG.num_partitions-1:0] part_idle_o
);

  localparam int unsigned PartW = clog2_min1(CFG.num_partitions);
  localparam int unsigned StageLatency = srg_qmgr_pkg::STAGE_LATENCY;

  typedef enum logic [1:0] {
    F_IDLE,
    F_ASK,
    F_WAIT,
    F_SEND
  } state_e;

  state_e    state_q;
  job_t      job_q;
  exponent_t exponent_q;
  logic      dropped;

  assign dropped = (state_q != F_IDLE) && part_reset_i[PartW'(job_q.part)];

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= F_IDLE;
      job_q <= '0;
      exponent_q <= '0;
    end else if (dropped) begin
      state_q <= F_IDLE;
    end else begin
      unique case (state_q)
        F_IDLE: begin
          if (job_valid_i) begin
            job_q <= job_i;
            exponent_q <= '0;
            state_q <= (job_i.opcode == OP_RSA_KEYGEN) ? F_ASK : F_SEND;
          end
        end
        F_ASK: begin
          if (frame_phase_i == FRAME_SHARED_PHASE) state_q <= F_WAIT;
        end
        F_WAIT: begin
          // An e of 2^32 or above is passed on as zero, which the context refuses as KEY_INVALID.
          if (stage_rsp_i.valid) begin
            exponent_q <= (stage_rsp_i.rdata[HOST_WORD_W-1:EXPONENT_W] == '0)
                ? exponent_t'(stage_rsp_i.rdata) : '0;
            state_q <= F_SEND;
          end
        end
        F_SEND:  state_q <= F_IDLE;
        default: state_q <= F_IDLE;
      endcase
    end
  end

  // OUTPUTS
  // Every context reads as busy while a request is held, so the scheduler hands over one at a time.
  assign free_o = (state_q == F_IDLE) ? free_i : '0;

  assign stage_req_o = '{
          valid: (state_q == F_ASK) && (frame_phase_i == FRAME_SHARED_PHASE) && !dropped,
          part: job_q.part,
          addr: job_q.stage_base
      };

  assign req_valid_o = (state_q == F_SEND) && !dropped;

  // The context keeps e from here on, so the staged word goes back in the cycle it takes the
  // request. An ECC request staged nothing, and its release frees nothing.
  assign stage_release_o = '{
          valid: req_valid_o && free_i[PartW'(job_q.part)],
          part: job_q.part,
          job_id: job_q.job_id
      };

  always_comb begin
    req_o = '0;
    req_o.job = job_q;
    req_o.exponent = exponent_q;
  end

  always_comb begin
    part_idle_o = '1;
    if (state_q != F_IDLE) part_idle_o[PartW'(job_q.part)] = 1'b0;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_valid_i |-> state_q == F_IDLE);

  a_context_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_o |-> free_i[PartW'(job_q.part)]);

  a_release_after_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_release_o.valid && job_q.opcode == OP_RSA_KEYGEN |-> $past(
      stage_rsp_i.valid
  ));

  a_answer_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_req_o.valid |-> ##StageLatency stage_rsp_i.valid || state_q == F_IDLE);
`endif

endmodule
