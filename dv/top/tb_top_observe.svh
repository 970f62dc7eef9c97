  // OBSERVATION POINTS
  // Each core's hold is timed from its dispatch cycle to its end report, both included, and the
  // cycles are summed per job. A job is finished when every half that started has ended and no
  // half is still to come, and its record must then carry exactly that sum.
  typedef struct {
    bit         open;
    opcode_e    opcode;
    int         runs_started;
    int         runs_ended;
    bit         second_ended;
    bit         ended_early;
    bit         aborted;
    longint     held;
  } core_job_t;

  typedef struct {
    opcode_e opcode;
    longint  held;
    int      runs;
  } finished_job_t;

  core_job_t      core_jobs[bit [7:0]];  // by {partition, job_id}
  finished_job_t  finished[NP][$];
  longint         dispatch_cycle[CFG.num_cores];
  bit [7:0]       core_job_key[CFG.num_cores];
  crt_half_e      core_half[CFG.num_cores];
  longint         abort_cycle[CFG.num_cores];  // end report of the last aborted job
  bit             core_busy[CFG.num_cores];
  longint         busy_total[NP];  // every held cycle since the counters were last cleared
  longint         aborted_total[NP];
  longint         charged_total[NP];  // sum of the records' charged fields
  int             key_requests[NP];
  int             dispatches[NP];
  bit             observe_on = 1'b1;
  bit             share_on;  // count held cycles per partition
  longint         share_cycles[NP];
  longint         core_start[CFG.num_cores][$];  // recent holds of each core
  longint         core_end[CFG.num_cores][$];  // -1 while the job runs
  bit             counters_on;  // the build has the charge counters
  int             light_partition = -1;
  longint         light_ready[$];  // ready cycles of the light partition's jobs
  longint         light_jobs;
  longint         light_worst = -1_000_000;  // dispatch less (first free + 200), worst seen

  function automatic int cores_busy();
    int count = 0;
    for (int c = 0; c < int'(CFG.num_cores); c++) count += core_busy[c];
    return count;
  endfunction

  function automatic void observe_clear();
    core_jobs.delete();
    for (int p = 0; p < int'(NP); p++) begin
      finished[p].delete();
      busy_total[p] = 0;
      aborted_total[p] = 0;
      charged_total[p] = 0;
      key_requests[p] = 0;
      dispatches[p] = 0;
    end
    for (int c = 0; c < int'(CFG.num_cores); c++) begin
      core_busy[c] = 1'b0;
      core_start[c].delete();
      core_end[c].delete();
    end
    for (int p = 0; p < int'(NP); p++) share_cycles[p] = 0;
    light_ready.delete();
  endfunction

  function automatic void core_dispatched(int c, dispatch_t info);
    bit [7:0] key = {info.job.part, 1'b0, info.job.job_id};
    int p = int'(info.job.part);
    if (core_busy[c]) fail($sformatf("core %0d: dispatch while it holds a job", c));
    core_busy[c] = 1'b1;
    dispatch_cycle[c] = longint'(cycle);
    core_job_key[c] = key;
    core_half[c] = info.half;
    dispatches[p]++;
    core_start[c].push_back(longint'(cycle));
    core_end[c].push_back(-1);
    if (core_start[c].size() > 64) begin
      void'(core_start[c].pop_front());
      void'(core_end[c].pop_front());
    end
    light_dispatched(c, info);
    if (verbose)
      $display("top: cycle %0d core %0d dispatch partition %0d job %0d opcode %02h half %0d", cycle,
               c, p, info.job.job_id, info.job.opcode, info.half);
    if (info.half == HALF_SECOND) begin
      if (!core_jobs.exists(key) || !core_jobs[key].open ||
          core_jobs[key].opcode != OP_RSA_CRT_SIGN)
        fail($sformatf("core %0d: second half of partition %0d job %0d without a first", c, p,
                       info.job.job_id));
    end else begin
      if (core_jobs.exists(key) && core_jobs[key].open)
        fail($sformatf("core %0d: partition %0d job %0d dispatched again while it runs", c, p,
                       info.job.job_id));
      core_jobs[key] = '{1'b1, info.job.opcode, 0, 0, 1'b0, 1'b0, 1'b0, 0};
    end
    if (core_jobs.exists(key)) core_jobs[key].runs_started++;
  endfunction

  function automatic void core_ended(int c, core_done_t info);
    longint held = longint'(cycle) - dispatch_cycle[c] + 1;
    bit [7:0] key = {info.part, 1'b0, info.job_id};
    int p = int'(info.part);
    if (!core_busy[c]) begin
      fail($sformatf("core %0d: end report without a job", c));
      return;
    end
    core_busy[c] = 1'b0;
    if (core_end[c].size() > 0) core_end[c][core_end[c].size()-1] = longint'(cycle);
    if (verbose)
      $display("top: cycle %0d core %0d end partition %0d job %0d status %02h used %0d%s", cycle, c,
               p, info.job_id, info.status, info.used, info.aborted ? " aborted" : "");
    if (key != core_job_key[c])
      fail($sformatf("core %0d: end report names partition %0d job %0d, dispatch was %0d/%0d", c,
                     p, info.job_id, core_job_key[c][7:5], core_job_key[c][3:0]));
    if (longint'(info.used) != held)
      fail($sformatf("core %0d: partition %0d job %0d reports %0d cycles, held %0d", c, p,
                     info.job_id, info.used, held));
    busy_total[p] += held;
    if (info.aborted) abort_cycle[c] = longint'(cycle);
    if (!core_jobs.exists(key) || !core_jobs[key].open) begin
      if (info.aborted) aborted_total[p] += held;
      return;
    end
    core_jobs[key].runs_ended++;
    core_jobs[key].held += held;
    core_jobs[key].aborted |= info.aborted;
    if (info.half == HALF_SECOND) core_jobs[key].second_ended = 1'b1;
    if (info.status != ST_OK) core_jobs[key].ended_early = 1'b1;
    if (core_jobs[key].runs_ended == core_jobs[key].runs_started &&
        (core_jobs[key].opcode != OP_RSA_CRT_SIGN || core_jobs[key].second_ended ||
         core_jobs[key].ended_early || core_jobs[key].aborted)) begin
      core_jobs[key].open = 1'b0;
      // An aborted job keeps every cycle it held, those of a half that ended before the reset too.
      if (core_jobs[key].aborted) aborted_total[p] += core_jobs[key].held;
      else
        finished[p].push_back('{core_jobs[key].opcode, core_jobs[key].held,
                                core_jobs[key].runs_started});
    end
  endfunction

  // The record of a job that held a core names a finished job of its partition with the same
  // opcode and exactly its cycles. The result is the number of core runs, -1 when none matches.
  function automatic int match_record(int p, host_word_t word0, host_word_t word1);
    longint charged = longint'(word1[47:0]);
    opcode_e opcode = opcode_e'(word0[47:40]);
    string seen = "";
    charged_total[p] += charged;
    if (!observe_on) return -1;
    if (charged == 0) return 0;
    if (opcode inside {OP_RSA_KEYGEN, OP_ECC_KEYGEN}) return match_keygen_record(p, word0, charged);
    for (int i = 0; i < finished[p].size(); i++) begin
      if (finished[p][i].opcode == opcode && finished[p][i].held == charged) begin
        int runs = finished[p][i].runs;
        finished[p].delete(i);
        pass_check();
        return runs;
      end
      seen = {seen, $sformatf(" %02h:%0d", finished[p][i].opcode, finished[p][i].held)};
    end
    fail($sformatf("partition %0d tag %08h: charged %0d, no finished job of opcode %02h (%s)", p,
                   word0[31:0], charged, opcode, seen));
    return -1;
  endfunction

  // Every core cycle ends up in a record, unless its job was aborted.
  function automatic void check_finished_matched(int p);
    for (int i = 0; i < finished[p].size(); i++)
      fail($sformatf("partition %0d: opcode %02h held cores %0d cycles, and no record has it", p,
                     finished[p][i].opcode, finished[p][i].held));
    finished[p].delete();
  endfunction

  // Jobs of a reset partition that ended on their core before the reset get no record, and their
  // cycles stay charged beside those of the aborted jobs.
  function automatic void observe_part_reset_done(int p);
    for (int i = 0; i < finished[p].size(); i++) aborted_total[p] += finished[p][i].held;
    finished[p].delete();
  endfunction

  // Both halves of one RSA-CRT job of the partition hold cores.
  function automatic bit crt_on_two_cores(int p);
    for (int a = 0; a < int'(CFG.num_cores); a++) begin
      for (int b = 0; b < int'(CFG.num_cores); b++) begin
        if (a != b && core_busy[a] && core_busy[b] && core_half[a] == HALF_FIRST &&
            core_half[b] == HALF_SECOND && core_job_key[a] == core_job_key[b] &&
            int'(core_job_key[a][7:5]) == p)
          return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void counters_cleared(int p);
    busy_total[p] = 0;
    aborted_total[p] = 0;
    charged_total[p] = 0;
  endfunction

  // KEY STORE ISOLATION
  // A core key request carries its job's partition, which must own the slot.
  function automatic void key_request(int c, key_req_t request);
    key_owner_t owner = u_dut.key_owner[request.slot];
    int p = int'(request.part);
    key_requests[p]++;
    if (!owner.assigned || owner.owner != request.part)
      fail($sformatf("core %0d: partition %0d %s slot %0d, owned by %0d (assigned %0d)", c, p,
                     request.write ? "writes" : "reads", request.slot, owner.owner,
                     owner.assigned));
  endfunction

  // LIGHT-LOAD BOUND
  // A job of the light partition must be dispatched within 200 cycles of the end of the first
  // core to free after the cycle the job was ready on chip. A core idle at that cycle counts as
  // free then.
  function automatic longint first_free_after(longint ready);
    longint first = 64'h7FFF_FFFF_FFFF_FFFF;
    for (int c = 0; c < int'(CFG.num_cores); c++) begin
      longint free_at = ready;
      for (int i = 0; i < core_start[c].size(); i++) begin
        if (core_start[c][i] <= ready && (core_end[c][i] < 0 || core_end[c][i] >= ready))
          free_at = core_end[c][i] < 0 ? 64'h7FFF_FFFF_FFFF_FFFF : core_end[c][i];
      end
      if (free_at < first) first = free_at;
    end
    return first;
  endfunction

  function automatic void light_dispatched(int c, dispatch_t info);
    longint ready;
    longint first;
    if (int'(info.job.part) != light_partition || info.half == HALF_SECOND) return;
    if (light_ready.size() == 0) begin
      fail($sformatf("core %0d: light job dispatched before it was ready", c));
      return;
    end
    ready = light_ready.pop_front();
    first = first_free_after(ready);
    light_jobs++;
    if (longint'(cycle) - (first + 200) > light_worst)
      light_worst = longint'(cycle) - (first + 200);
    if (longint'(cycle) > first + 200)
      fail($sformatf("light job ready at %0d dispatched at %0d, first core free at %0d", ready,
                     cycle, first));
    else pass_check();
  endfunction

  always @(posedge clk) begin
    if (rst_n && light_partition >= 0 && u_dut.job_valid && u_dut.job_ready &&
        int'(u_dut.job.part) == light_partition)
      light_ready.push_back(longint'(cycle));
  end

  for (genvar c = 0; c < int'(CFG.num_cores); c++) begin : g_observe
    always @(posedge clk) begin
      if (!rst_n) begin
        core_busy[c] = 1'b0;
      end else begin
        if (share_on && core_busy[c]) share_cycles[core_job_key[c][7:5]]++;
        if (u_dut.core_done_valid[c]) core_ended(c, u_dut.core_done[c]);
        if (u_dut.dispatch_valid[c]) begin
          core_dispatched(c, u_dut.dispatch);
          if (share_on) share_cycles[u_dut.dispatch.job.part]++;
        end
        if (u_dut.core_key_req[c].valid) key_request(c, u_dut.core_key_req[c]);
      end
    end
  end

  // CHARGE COUNTERS
  localparam logic [11:0] REG_CHARGE_CLEAR = 12'h030;
  localparam logic [11:0] REG_BUSY_BASE = 12'h300;  // + 16 * partition

  task automatic read_counter(int p, int offset, output longint value);
    logic [31:0] low;
    logic [31:0] high;
    apb_read(REG_BUSY_BASE + 12'(16 * p + offset), low);
    apb_read(REG_BUSY_BASE + 12'(16 * p + offset + 4), high);
    value = longint'({high[15:0], low});
  endtask

  // At a quiet point BUSY and CHARGED of every partition equal the records' charges plus the
  // cycles of aborted jobs, and the cores' own count.
  task automatic check_counters(string where);
    longint busy;
    longint charged;
    longint start = longint'(cycle);
    while (cores_busy() != 0 && longint'(cycle) - start < 200_000) @(posedge clk);
    if (cores_busy() != 0) fail($sformatf("%s: cores still busy", where));
    for (int p = 0; p < int'(NP); p++) check_finished_matched(p);
    if (!counters_on) return;
    for (int p = 0; p < int'(NP); p++) begin
      read_counter(p, 0, busy);
      read_counter(p, 8, charged);
      if (busy != busy_total[p] || charged != busy_total[p] ||
          busy_total[p] != charged_total[p] + aborted_total[p])
        fail($sformatf("%s: partition %0d BUSY %0d CHARGED %0d, held %0d, records %0d, aborted %0d",
                       where, p, busy, charged, busy_total[p], charged_total[p],
                       aborted_total[p]));
      else pass_check();
    end
  endtask
