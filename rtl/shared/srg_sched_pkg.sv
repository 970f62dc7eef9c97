// Records the scheduler keeps of each core's job and of each RSA-CRT job.
package srg_sched_pkg;
  import srg_pkg::*;

  typedef enum logic [1:0] {
    LEG_PENDING   = 2'd0,
    LEG_RUNNING   = 2'd1,
    LEG_DONE      = 2'd2,
    LEG_CANCELLED = 2'd3
  } leg_e;

  // the job on a core
  typedef struct packed {
    logic                valid;
    part_id_t            part;
    logic [JOB_ID_W-1:0] job_id;
    crt_half_e           half;
    core_id_t            entry;
    slot_id_t            key;
    cost_t               charge;
    logic                slot;
    logic                sub;      // a key-generation sub-job
    logic                last;     // its end completes the generation request
    cost_t               carried;  // cycles of the request's earlier sub-jobs
  } run_t;

  // one RSA-CRT job, both halves
  typedef struct packed {
    logic         valid;
    job_t         job;
    core_id_t     first_core;
    leg_e         first;
    leg_e         second;
    core_id_t     second_core;
    logic         second_slot;
    cost_t        used;
    status_e      status;
    result_code_e result;
    logic         drop;
  } crt_t;

  typedef enum logic [2:0] {
    ACT_NONE   = 3'd0,
    ACT_HEAD   = 3'd1,  // dispatch a partition's head job (or its first half)
    ACT_SECOND = 3'd2,  // dispatch a pending second half
    ACT_REJECT = 3'd3,  // complete a head job with ENTROPY
    ACT_CANCEL = 3'd4   // cancel a pending second half for entropy
  } act_e;

endpackage
