  // APB4 DRIVER
  // Signals change just after a rising edge and are sampled at the next one. Tests that fork
  // processes share each driver through its lock.
  semaphore apb_lock = new(1);
  semaphore page_lock = new(1);

  task automatic apb_access(bit write, logic [11:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata, output bit slverr);
    int wait_cycles = 0;
    apb_lock.get(1);
    @(posedge clk);
    apb_psel    <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite  <= write;
    apb_paddr   <= addr;
    apb_pwdata  <= wdata;
    apb_pstrb   <= write ? 4'hF : 4'h0;
    @(posedge clk);
    apb_penable <= 1'b1;
    do begin
      @(posedge clk);
      wait_cycles++;
    end while (!apb_pready && wait_cycles < 1000);
    if (!apb_pready) fail($sformatf("APB %03h: no PREADY", addr));
    if (wait_cycles != 1) fail($sformatf("APB %03h: PREADY after %0d cycles", addr, wait_cycles));
    rdata = apb_prdata;
    slverr = apb_pslverr;
    apb_psel    <= 1'b0;
    apb_penable <= 1'b0;
    apb_lock.put(1);
  endtask

  task automatic apb_write(logic [11:0] addr, logic [31:0] data);
    logic [31:0] unused;
    bit slverr;
    apb_access(1'b1, addr, data, unused, slverr);
    if (slverr) fail($sformatf("APB write %03h: PSLVERR", addr));
  endtask

  task automatic apb_read(logic [11:0] addr, output logic [31:0] data);
    bit slverr;
    apb_access(1'b0, addr, '0, data, slverr);
    if (slverr) fail($sformatf("APB read %03h: PSLVERR", addr));
  endtask

  task automatic apb_expect(logic [11:0] addr, logic [31:0] mask, logic [31:0] expected,
                            string name);
    logic [31:0] data;
    apb_read(addr, data);
    if ((data & mask) !== (expected & mask))
      fail($sformatf("APB %s (%03h): read %08h, expected %08h under mask %08h", name, addr, data,
                     expected, mask));
    else pass_check();
  endtask

  // AXI4-LITE DRIVER
  task automatic page_access_write(logic [14:0] addr, logic [31:0] data, output logic [1:0] resp);
    bit aw_done = 1'b0;
    bit w_done = 1'b0;
    int wait_cycles = 0;
    page_lock.get(1);
    @(posedge clk);
    axil_awvalid <= 1'b1;
    axil_awaddr  <= addr;
    axil_wvalid  <= 1'b1;
    axil_wdata   <= data;
    axil_wstrb   <= 4'hF;
    axil_bready  <= 1'b1;
    while (!(aw_done && w_done) && wait_cycles < 1000) begin
      @(posedge clk);
      wait_cycles++;
      if (axil_awvalid && axil_awready) begin
        axil_awvalid <= 1'b0;
        aw_done = 1'b1;
      end
      if (axil_wvalid && axil_wready) begin
        axil_wvalid <= 1'b0;
        w_done = 1'b1;
      end
    end
    while (!axil_bvalid && wait_cycles < 1000) begin
      @(posedge clk);
      wait_cycles++;
    end
    if (wait_cycles >= 1000) fail($sformatf("page write %04h: no response", addr));
    resp = axil_bresp;
    axil_bready <= 1'b0;
    axil_awvalid <= 1'b0;
    axil_wvalid <= 1'b0;
    page_lock.put(1);
  endtask

  task automatic page_access_read(logic [14:0] addr, output logic [31:0] data,
                                  output logic [1:0] resp);
    int wait_cycles = 0;
    page_lock.get(1);
    @(posedge clk);
    axil_arvalid <= 1'b1;
    axil_araddr  <= addr;
    axil_rready  <= 1'b1;
    do begin
      @(posedge clk);
      wait_cycles++;
    end while (!(axil_arvalid && axil_arready) && wait_cycles < 1000);
    axil_arvalid <= 1'b0;
    while (!axil_rvalid && wait_cycles < 1000) begin
      @(posedge clk);
      wait_cycles++;
    end
    if (wait_cycles >= 1000) fail($sformatf("page read %04h: no response", addr));
    data = axil_rdata;
    resp = axil_rresp;
    axil_rready <= 1'b0;
    page_lock.put(1);
  endtask

  task automatic page_write(int p, logic [11:0] offset, logic [31:0] data);
    logic [1:0] resp;
    page_access_write(15'(p * 4096) + 15'(offset), data, resp);
    if (resp != 2'b00) fail($sformatf("page %0d write %03h: response %0d", p, offset, resp));
  endtask

  task automatic page_read(int p, logic [11:0] offset, output logic [31:0] data);
    logic [1:0] resp;
    page_access_read(15'(p * 4096) + 15'(offset), data, resp);
    if (resp != 2'b00) fail($sformatf("page %0d read %03h: response %0d", p, offset, resp));
  endtask

  task automatic page_expect(int p, logic [11:0] offset, logic [31:0] mask,
                             logic [31:0] expected, string name);
    logic [31:0] data;
    page_read(p, offset, data);
    if ((data & mask) !== (expected & mask))
      fail($sformatf("page %0d %s (%03h): read %08h, expected %08h under mask %08h", p, name,
                     offset, data, expected, mask));
    else pass_check();
  endtask

  // RESET
  // The first reset falls before the first clock edge, as it does at power-up.
  task automatic apply_reset(int cycles);
    if (cycle == 0 && !clk) #1 rst_n = 1'b0;
    else @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  function automatic logic [39:0] heap_alloc(int p, int words);
    logic [39:0] addr = heap_next[p];
    heap_next[p] = heap_next[p] + 40'(((8 * words + 63) / 64) * 64);
    if (heap_next[p] > region(p) + HEAP_END) begin
      heap_next[p] = region(p) + HEAP_OFFSET;
      addr = heap_next[p];
      heap_next[p] = heap_next[p] + 40'(((8 * words + 63) / 64) * 64);
    end
    return addr;
  endfunction

  task automatic set_window(int p, int w, logic [39:0] base, logic [39:0] limit, bit read,
                            bit write);
    logic [11:0] addr = 12'h100 + 12'(64 * p + 16 * w);
    apb_write(addr, base[31:0]);
    apb_write(addr + 4, 32'(base[39:32]));
    apb_write(addr + 8, limit[31:0]);
    apb_write(addr + 12, 32'(limit[39:32]) | (32'(read) << 16) | (32'(write) << 17));
    win_base[p][w] = base;
    win_limit[p][w] = limit;
    win_read[p][w] = read;
    win_write[p][w] = write;
    tlm_set_window(p, w, longint'(base), longint'(limit), int'(read), int'(write));
  endtask

  task automatic set_quota(int p, int quota);
    apb_write(REG_QUOTA_BASE + 12'(4 * p), 32'(quota));
    quota_of[p] = quota;
  endtask

  task automatic set_owner(int slot, int owner, bit assigned);
    apb_write(REG_KEY_OWNER_BASE + 12'(4 * slot), 32'(owner) | (32'(assigned) << 7));
    tlm_set_owner(slot, owner, int'(assigned));
  endtask

  // Window 0 covers the partition's region. The error pages are inside it.
  task automatic setup_partition(int p, int quota, int cq_size_log2 = CQ_LOG2);
    set_window(p, 0, region(p), region(p) + REGION_SIZE - 1, 1'b1, 1'b1);
    for (int w = 1; w < 4; w++) begin
      win_base[p][w] = 40'h1;
      win_limit[p][w] = 40'h0;
    end
    set_quota(p, quota);
    sq_base[p] = region(p) + SQ_OFFSET;
    cq_base[p] = region(p) + CQ_OFFSET;
    cq_log2[p] = cq_size_log2;
    consume_hold[p] = 1'b0;
    for (int i = 0; i < (1 << cq_log2[p]) * 2; i++) host_write(cq_base[p] + 40'(8 * i), '0);
    page_write(p, PG_SQ_BASE_LO, sq_base[p][31:0]);
    page_write(p, PG_SQ_BASE_HI, 32'(sq_base[p][39:32]));
    page_write(p, PG_SQ_SIZE, SQ_LOG2);
    page_write(p, PG_CQ_BASE_LO, cq_base[p][31:0]);
    page_write(p, PG_CQ_BASE_HI, 32'(cq_base[p][39:32]));
    page_write(p, PG_CQ_SIZE, cq_log2[p]);
    page_write(p, PG_IRQ_ENABLE, 32'h7);
    page_write(p, PG_CTRL, 32'h1);
    cq_enabled[p] = 1'b1;
    sq_tail[p] = 0;
    cq_head[p] = 0;
    records_seen[p] = 0;
    failed_records[p] = 0;
    fetched[p] = 0;
    drained[p] = 0;
    heap_next[p] = region(p) + HEAP_OFFSET;
    part_active[p] = 1'b1;
    add_error_range(region(p) + READ_SLVERR_PAGE, region(p) + READ_SLVERR_PAGE + 40'hFFF, 1'b0,
                    2'b10);
    add_error_range(region(p) + READ_DECERR_PAGE, region(p) + READ_DECERR_PAGE + 40'hFFF, 1'b0,
                    2'b11);
    add_error_range(region(p) + WRITE_SLVERR_PAGE, region(p) + WRITE_SLVERR_PAGE + 40'hFFF,
                    1'b1, 2'b10);
    add_error_range(region(p) + WRITE_DECERR_PAGE, region(p) + WRITE_DECERR_PAGE + 40'hFFF,
                    1'b1, 2'b11);
  endtask

  // OPERANDS
  function automatic void write_words(logic [39:0] addr, host_word_t words[], int count);
    for (int i = 0; i < count; i++) host_write(addr + 40'(8 * i), i < words.size() ? words[i] : '0);
  endfunction

  // hex string, most significant digit first, to little-endian host words
  function automatic void hex_to_words(string hex, int count, ref host_word_t words[]);
    int digits = hex.len();
    words = new[count];
    for (int i = 0; i < count; i++) begin
      int last = digits - 1 - 16 * i;
      int first = last - 15;
      words[i] = '0;
      if (last < 0) continue;
      if (first < 0) first = 0;
      words[i] = hex.substr(first, last).atohex();
    end
  endfunction

  function automatic logic [39:0] place_hex(int p, string hex, int count);
    host_word_t words[];
    logic [39:0] addr = heap_alloc(p, count);
    hex_to_words(hex, count, words);
    write_words(addr, words, count);
    return addr;
  endfunction

  function automatic logic [39:0] place_words(int p, host_word_t words[], int count);
    logic [39:0] addr = heap_alloc(p, count);
    write_words(addr, words, count);
    return addr;
  endfunction

  function automatic logic [39:0] result_buffer(int p, int count);
    logic [39:0] addr = heap_alloc(p, count);
    for (int i = 0; i < count; i++) host_write(addr + 40'(8 * i), dst_fill | 64'(i));
    return addr;
  endfunction

  // DESCRIPTORS
  typedef struct {
    logic [7:0]  opcode;
    logic [7:0]  flags;
    logic [7:0]  curve;
    int          bits;
    int          slot;
    int          exp_bits;
    logic [39:0] src[3];
    logic [39:0] dst[2];
    host_word_t  poison[8];  // ORed into the words, for reserved-bit cases
  } desc_t;

  function automatic desc_t blank_desc(logic [7:0] opcode, int bits);
    desc_t desc;
    desc.opcode = opcode;
    desc.flags = '0;
    desc.curve = '0;
    desc.bits = bits;
    desc.slot = 0;
    desc.exp_bits = 0;
    for (int i = 0; i < 3; i++) desc.src[i] = '0;
    for (int i = 0; i < 2; i++) desc.dst[i] = '0;
    for (int i = 0; i < 8; i++) desc.poison[i] = '0;
    return desc;
  endfunction

  // Writes the descriptor at the ring tail and asks the model. The doorbell is separate.
  function automatic int queue_desc(int p, desc_t desc, int dst_words);
    host_word_t word[8];
    int tag = (p << 24) | next_tag[p];
    logic [39:0] entry = sq_base[p] + 40'(64 * sq_tail[p]);
    int status;
    next_tag[p]++;
    word[0] = 64'(desc.opcode) | (64'(desc.flags) << 8) | (64'(desc.curve) << 16) |
        (64'(desc.bits[15:0]) << 32) | (64'(desc.slot[8:0]) << 48);
    word[1] = 64'(unsigned'(tag)) | (64'(desc.exp_bits[15:0]) << 32);
    for (int i = 0; i < 3; i++) word[2+i] = 64'(desc.src[i]);
    for (int i = 0; i < 2; i++) word[5+i] = 64'(desc.dst[i]);
    word[7] = '0;
    for (int i = 0; i < 8; i++) host_write(entry + 40'(8 * i), word[i] | desc.poison[i]);
    job_dst[{p[7:0], tag}] = desc.dst[0];
    job_dst_words[{p[7:0], tag}] = dst_words;
    status = tlm_submit(p, longint'(entry));
    if (verbose)
      $display("top: cycle %0d partition %0d tag %08h opcode %02h bits %0d queued, expect %02h",
               cycle, p, tag, desc.opcode, desc.bits, status);
    sq_tail[p] = (sq_tail[p] + 1) % (1 << SQ_LOG2);
    return tag;
  endfunction

  task automatic doorbell(int p);
    page_write(p, PG_SQ_TAIL, 32'(sq_tail[p]));
  endtask

  task automatic submit(int p, desc_t desc, int dst_words, output int tag);
    tag = queue_desc(p, desc, dst_words);
    doorbell(p);
  endtask

  // COMPLETIONS
  longint record_cycles[$];
  longint record_cycle_of[bit [39:0]];  // by {partition, tag}
  int     record_status_of[bit [39:0]];
  host_word_t victim_words0[int];  // records of one partition by tag
  host_word_t victim_words1[int];
  int         flood_victim = -1;

  function automatic void take_record(int p, host_word_t word0, host_word_t word1, bit from_fifo);
    int tag = int'(word0[31:0]);
    int status = int'(word0[39:32]);
    bit [39:0] key = {p[7:0], tag};
    if (verbose)
      $display("top: cycle %0d partition %0d record %016h %016h%s", cycle, p, word0, word1,
               from_fifo ? " from the overflow FIFO" : "");
    if (!from_fifo) records_seen[p]++;
    record_cycles.push_back(longint'(cycle));
    record_cycle_of[key] = longint'(cycle);
    record_status_of[key] = status;
    if (p == flood_victim) begin
      victim_words0[tag] = word0;
      victim_words1[tag] = word1;
    end
    if (tlm_complete(p, word0, word1, match_record(p, word0, word1)) != 0) begin
      fail(tlm_message());
      return;
    end
    pass_check();

    // result buffer
    if (job_dst.exists(key) && job_dst_words[key] > 0) begin
      int words = tlm_result_words(p, tag);
      for (int i = 0; i < job_dst_words[key]; i++) begin
        host_word_t seen = mem_read(job_dst[key] + 40'(8 * i));
        host_word_t expected = (status == 0 && i < words) ? tlm_result_word(p, tag, i) :
            (dst_fill | 64'(i));
        if (seen !== expected) begin
          fail($sformatf("partition %0d tag %08h: result word %0d is %016h, expected %016h", p,
                         tag, i, seen, expected));
          break;
        end
      end
    end
  endfunction

  // Reads the overflow FIFO dry. Each record counts as a completion.
  task automatic drain_overflow(int p);
    logic [31:0] count;
    logic [31:0] data[4];
    page_read(p, PG_OVF_COUNT, count);
    for (int r = 0; r < int'(count[3:0]); r++) begin
      for (int i = 0; i < 4; i++) page_read(p, PG_OVF_DATA0 + 12'(4 * i), data[i]);
      take_record(p, {data[1], data[0]}, {data[3], data[2]}, 1'b1);
      drained[p]++;
    end
  endtask

  // Moves CQ_HEAD up to what has been seen, so the ring never runs full.
  task automatic consume(int p);
    int tail = records_seen[p] % (1 << cq_log2[p]);
    if (tail != cq_head[p] && !consume_hold[p]) begin
      page_write(p, PG_CQ_HEAD, 32'(tail));
      cq_head[p] = tail;
    end
  endtask

  function automatic int pending_all();
    int total = 0;
    for (int p = 0; p < int'(NP); p++) if (part_active[p]) total += tlm_pending(p);
    return total;
  endfunction

  // Waits until the model expects no record, consuming the rings meanwhile. A run with no new
  // record for stall_limit cycles ends the wait, because a ring paused by an unexpected status
  // would otherwise hold it until the watchdog.
  longint unsigned stall_limit = 400_000;

  function automatic int records_all();
    int total = 0;
    for (int p = 0; p < int'(NP); p++) total += records_seen[p] + failed_records[p];
    return total;
  endfunction

  task automatic wait_done(longint unsigned limit, string what);
    longint unsigned start = cycle;
    longint unsigned last_progress = cycle;
    int last_records = records_all();
    while (pending_all() != 0) begin
      if (records_all() != last_records) begin
        last_records = records_all();
        last_progress = cycle;
      end
      if (cycle - start > limit || cycle - last_progress > stall_limit) begin
        for (int p = 0; p < int'(NP); p++)
          if (part_active[p] && tlm_pending(p) != 0)
            fail($sformatf("%s: partition %0d still waits for %0d records", what, p,
                           tlm_pending(p)));
        return;
      end
      repeat (50) @(posedge clk);
      for (int p = 0; p < int'(NP); p++) if (part_active[p]) consume(p);
    end

    // the ring state follows the last record's write response
    while ((write_queue.size() != 0 || resp_queue.size() != 0) && cycle - start < limit)
      @(posedge clk);
    repeat (20) @(posedge clk);
    for (int p = 0; p < int'(NP); p++) if (part_active[p]) consume(p);
    pass_check();
  endtask

  // The page shows the pause state the model predicts.
  task automatic check_pause(int p);
    logic [31:0] status;
    page_read(p, PG_STATUS, status);
    if (status[0] !== 1'(tlm_paused(p)) ||
        (tlm_paused(p) && status[15:8] !== 8'(tlm_pause_code(p))))
      fail($sformatf("partition %0d: STATUS %08h, model paused %0d with code %02h", p, status,
                     tlm_paused(p), tlm_pause_code(p)));
    else pass_check();
  endtask

  task automatic resume(int p);
    page_write(p, PG_RESUME, 32'h1);
    tlm_resume(p);
  endtask

  // The head reaches the tail once every descriptor is fetched.
  task automatic check_heads(int p);
    page_expect(p, PG_SQ_HEAD, 32'hFFF, 32'(sq_tail[p]), "SQ_HEAD");
    page_expect(p, PG_CQ_TAIL, 32'hFFF, 32'(records_seen[p] % (1 << cq_log2[p])), "CQ_TAIL");
  endtask

  function automatic void final_checks();
    for (int p = 0; p < int'(NP); p++) begin
      if (part_active[p] && tlm_pending(p) != 0)
        fail($sformatf("partition %0d: %0d accepted descriptors without a record", p,
                       tlm_pending(p)));
    end
  endfunction
