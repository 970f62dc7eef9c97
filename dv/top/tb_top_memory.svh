  // HOST MEMORY
  // Word-addressed, 64 bits. Every word the testbench writes also goes to the model's mirror.
  host_word_t memory[longint unsigned];

  function automatic host_word_t mem_read(logic [39:0] addr);
    longint unsigned index = longint'(addr >> 3);
    return memory.exists(index) ? memory[index] : 64'hDEAD_BEEF_0BAD_F00D;
  endfunction

  function automatic void host_write(logic [39:0] addr, host_word_t data);
    memory[longint'(addr >> 3)] = data;
    tlm_mem_write(longint'(addr), data);
  endfunction

  // WINDOWS AND ERROR RANGES
  // The testbench copy of the window table, as programmed over APB.
  logic [39:0] win_base[NP][4];
  logic [39:0] win_limit[NP][4];
  bit          win_read[NP][4];
  bit          win_write[NP][4];

  typedef struct {
    logic [39:0] first;
    logic [39:0] last;
    bit          is_write;
    logic [1:0]  resp;
  } error_range_t;

  error_range_t error_ranges[$];

  function automatic void add_error_range(logic [39:0] first, logic [39:0] last, bit is_write,
                                          logic [1:0] resp, bit tell_model = 1'b1);
    error_ranges.push_back('{first, last, is_write, resp});
    if (tell_model) tlm_add_error(longint'(first), longint'(last), int'(is_write));
  endfunction

  function automatic logic [1:0] error_resp(logic [39:0] addr, bit is_write);
    foreach (error_ranges[i]) begin
      if (error_ranges[i].is_write == is_write && addr >= error_ranges[i].first &&
          addr <= error_ranges[i].last)
        return error_ranges[i].resp;
    end
    return 2'b00;
  endfunction

  function automatic int owner_of(logic [39:0] addr);
    int p = int'(addr >> 32) - 1;
    return (p >= 0 && p < int'(NP) && (addr & 40'hFF_FFFF_FFFF) - region(p) < REGION_SIZE) ? p :
        -1;
  endfunction

  // A burst must lie in one window of the owner of its first byte, with the right permission.
  function automatic bit burst_allowed(logic [39:0] addr, int beats, bit is_write);
    logic [39:0] last = addr + 40'(8 * beats - 1);
    int p = owner_of(addr);
    if (p < 0) return 1'b0;
    for (int w = 0; w < 4; w++) begin
      if (win_base[p][w] > win_limit[p][w]) continue;
      if (is_write ? !win_write[p][w] : !win_read[p][w]) continue;
      if (addr >= win_base[p][w] && last <= win_limit[p][w]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void check_burst(string kind, logic [39:0] addr, logic [7:0] len,
                                      logic [2:0] size, logic [1:0] burst, logic [3:0] cache,
                                      logic [2:0] prot, bit is_write);
    int beats = int'(len) + 1;
    if (size != 3'd3 || burst != 2'b01 || cache != 4'b0011 || prot != 3'b010)
      fail($sformatf("%s at %010h: size %0d burst %0d cache %b prot %b", kind, addr, size, burst,
                     cache, prot));
    if (beats > 16) fail($sformatf("%s at %010h: %0d beats", kind, addr, beats));
    if (addr[2:0] != 0) fail($sformatf("%s at %010h: unaligned", kind, addr));
    if ((addr >> 12) != ((addr + 40'(8 * beats - 1)) >> 12))
      fail($sformatf("%s at %010h: %0d beats cross a 4 KiB boundary", kind, addr, beats));
    if (!burst_allowed(addr, beats, is_write))
      fail($sformatf("%s at %010h, %0d beats: outside the windows of partition %0d", kind, addr,
                     beats, owner_of(addr)));
  endfunction

  // BUS TIMING KNOBS
  int ready_percent = 70;  // AxREADY, WREADY
  int valid_percent = 75;  // RVALID, BVALID
  int latency_max = 24;
  bit hold_wready = 1'b0;

  function automatic bit chance(int percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  // READ CHANNELS
  typedef struct {
    logic [3:0]  id;
    logic [39:0] addr;
    int          beats;
    longint      ready_at;
  } burst_t;

  burst_t read_queue[$];
  int     read_beat;
  bit     r_valid_q;
  longint last_read_beat[NP];  // cycle each partition's last read beat was taken

  always @(posedge clk) begin
    if (!rst_n) begin
      read_queue.delete();
      read_beat = 0;
      r_valid_q = 1'b0;
      m_arready <= 1'b0;
      m_rvalid  <= 1'b0;
      m_rid     <= '0;
      m_rdata   <= '0;
      m_rresp   <= '0;
      m_rlast   <= 1'b0;
    end else begin
      if (m_arvalid && m_arready) begin
        check_burst("read", m_araddr, m_arlen, m_arsize, m_arburst, m_arcache, m_arprot, 1'b0);
        if (in_sq(m_araddr)) descriptor_read(owner_of(m_araddr), int'(m_arlen) + 1);
        read_queue.push_back('{m_arid, m_araddr, int'(m_arlen) + 1,
                               longint'(cycle) + $urandom_range(1, latency_max)});
      end
      m_arready <= chance(ready_percent) && read_queue.size() < 16;

      if (r_valid_q && m_rready) begin
        if (owner_of(read_queue[0].addr) >= 0)
          last_read_beat[owner_of(read_queue[0].addr)] = longint'(cycle);
        read_beat++;
        if (read_beat == read_queue[0].beats) begin
          void'(read_queue.pop_front());
          read_beat = 0;
        end
        r_valid_q = 1'b0;
      end
      if (!r_valid_q && read_queue.size() > 0 && longint'(cycle) >= read_queue[0].ready_at &&
          chance(valid_percent)) begin
        logic [39:0] addr;
        addr = read_queue[0].addr + 40'(8 * read_beat);
        r_valid_q = 1'b1;
        m_rid   <= read_queue[0].id;
        m_rdata <= mem_read(addr);
        m_rresp <= error_resp(addr, 1'b0);
        m_rlast <= read_beat == read_queue[0].beats - 1;
      end
      m_rvalid <= r_valid_q;
    end
  end

  // WRITE CHANNELS
  typedef struct {
    logic [3:0]  id;
    logic [39:0] addr;
    int          beats;
    int          beat;
    logic [1:0]  resp;
    bit          strobes_full;
    host_word_t  first_word;
    longint      ready_at;
  } write_burst_t;

  write_burst_t write_queue[$];  // address accepted, data not complete
  write_burst_t resp_queue[$];  // data complete, response not given
  bit           b_valid_q;
  int           zero_strobe_beats[NP];

  // A record is taken when its last beat is accepted with every strobe set.
  function automatic void record_written(write_burst_t burst, host_word_t word1);
    int p = owner_of(burst.addr);
    // A reset partition takes no record. The beat check above allows only the beat already
    // presented when the reset was written.
    if (p >= 0 && in_part_reset[p]) return;
    if (p < 0 || !burst.strobes_full || burst.beats != 2) begin
      fail($sformatf("completion write at %010h: %0d beats, strobes full %0d", burst.addr,
                     burst.beats, burst.strobes_full));
      return;
    end
    if (burst.resp != 2'b00) begin
      tlm_completion_write_failed(p);
      failed_records[p]++;
      return;
    end
    check_ring_room(p, burst.addr);
    if (keygen_smoke_on) begin
      records_seen[p]++;
      keygen_smoke_records.push_back(burst.first_word);
      keygen_smoke_records.push_back(word1);
      return;
    end
    take_record(p, burst.first_word, word1, 1'b0);
  endfunction

  // A record goes to the tail entry, and the ring never holds more than size - 1 of them.
  function automatic void check_ring_room(int p, logic [39:0] addr);
    int size = 1 << cq_log2[p];
    int entry = int'((addr - cq_base[p]) >> 4);
    int held = (records_seen[p] - cq_head[p]) % size;
    if (entry != records_seen[p] % size)
      fail($sformatf("partition %0d: record at entry %0d, tail at %0d", p, entry,
                     records_seen[p] % size));
    if (held + 1 > size - 1)
      fail($sformatf("partition %0d: record written into a full ring (head %0d, %0d held)", p,
                     cq_head[p], held));
  endfunction

  function automatic bit in_sq(logic [39:0] addr);
    int p = owner_of(addr);
    return p >= 0 && part_active[p] && addr >= sq_base[p] &&
        addr < sq_base[p] + 40'(64 << SQ_LOG2);
  endfunction

  // A descriptor is fetched only while the partition is below its quota.
  function automatic void descriptor_read(int p, int beats);
    int in_flight;
    fetched[p] += (beats + 7) / 8;
    in_flight = fetched[p] - records_seen[p] - drained[p];
    if (in_flight > quota_of[p])
      fail($sformatf("partition %0d: %0d jobs in flight with a quota of %0d", p, in_flight,
                     quota_of[p]));
  endfunction

  // A completion write of the partition has its address accepted and no response yet.
  function automatic bit cq_write_in_flight(int p);
    foreach (write_queue[i]) if (in_cq(write_queue[i].addr) && owner_of(write_queue[i].addr) == p)
      return 1'b1;
    foreach (resp_queue[i]) if (in_cq(resp_queue[i].addr) && owner_of(resp_queue[i].addr) == p)
      return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit in_cq(logic [39:0] addr);
    int p = owner_of(addr);
    return p >= 0 && cq_enabled[p] && addr >= cq_base[p] &&
        addr < cq_base[p] + 40'(16 << cq_log2[p]);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      write_queue.delete();
      resp_queue.delete();
      b_valid_q = 1'b0;
      m_awready <= 1'b0;
      m_wready  <= 1'b0;
      m_bvalid  <= 1'b0;
      m_bid     <= '0;
      m_bresp   <= '0;
    end else begin
      if (m_awvalid && m_awready) begin
        check_burst("write", m_awaddr, m_awlen, m_awsize, m_awburst, m_awcache, m_awprot, 1'b1);
        write_queue.push_back('{m_awid, m_awaddr, int'(m_awlen) + 1, 0, 2'b00, 1'b1, '0, 0});
      end

      if (m_wvalid && m_wready) begin
        if (write_queue.size() == 0) begin
          fail("write beat without an open burst");
        end else begin
          logic [39:0] addr;
          host_word_t old_word;
          host_word_t new_word;
          int p;
          addr = write_queue[0].addr + 40'(8 * write_queue[0].beat);
          old_word = mem_read(addr);
          p = owner_of(addr);
          for (int b = 0; b < 8; b++)
            new_word[8*b+:8] = m_wstrb[b] ? m_wdata[8*b+:8] : old_word[8*b+:8];
          if (m_wstrb != 8'hFF) write_queue[0].strobes_full = 1'b0;
          // A beat already presented when the reset was written keeps its strobes, as AXI
          // requires. Every later beat of the partition must carry none.
          if (p >= 0 && in_part_reset[p]) begin
            if (verbose)
              $display("top: cycle %0d partition %0d in reset: beat %0d of %010h, strobes %02h",
                       cycle, p, write_queue[0].beat, write_queue[0].addr, m_wstrb);
            if (presented_at_reset[p]) presented_at_reset[p] = 1'b0;
            else if (m_wstrb != 0)
              fail($sformatf("partition %0d: write beat at %010h with strobes %02h after its reset",
                             p, addr, m_wstrb));
          end
          if (p >= 0 && m_wstrb == 0) zero_strobe_beats[p]++;
          if (m_wstrb != 0 && error_resp(addr, 1'b1) == 0) memory[longint'(addr >> 3)] = new_word;
          if (error_resp(addr, 1'b1) != 0) write_queue[0].resp = error_resp(addr, 1'b1);
          if (write_queue[0].beat == 0) begin
            write_queue[0].first_word = m_wdata;
            if (in_cq(addr) && m_wstrb == 8'hFF) record_started(p, m_wdata);
          end
          if (m_wlast != (write_queue[0].beat == write_queue[0].beats - 1))
            fail($sformatf("WLAST %0d on beat %0d of %0d at %010h", m_wlast, write_queue[0].beat,
                           write_queue[0].beats, write_queue[0].addr));
          write_queue[0].beat++;
          if (write_queue[0].beat == write_queue[0].beats) begin
            write_burst_t done;
            done = write_queue.pop_front();
            done.ready_at = longint'(cycle) + $urandom_range(1, latency_max);
            if (in_cq(done.addr)) record_written(done, m_wdata);
            resp_queue.push_back(done);
          end
        end
      end
      m_wready <= !hold_wready && write_queue.size() > 0 && chance(ready_percent);
      m_awready <= chance(ready_percent) && write_queue.size() < 8;

      if (b_valid_q && m_bready) begin
        void'(resp_queue.pop_front());
        b_valid_q = 1'b0;
      end
      if (!b_valid_q && resp_queue.size() > 0 && longint'(cycle) >= resp_queue[0].ready_at &&
          chance(valid_percent)) begin
        b_valid_q = 1'b1;
        m_bid   <= resp_queue[0].id;
        m_bresp <= resp_queue[0].resp;
      end
      m_bvalid <= b_valid_q;
    end
  end

  // A record may go out only when no write of its job's result is still waiting for a response.
  function automatic void record_started(int p, host_word_t word0);
    int tag = int'(word0[31:0]);
    logic [39:0] first;
    logic [39:0] last;
    if (!job_dst.exists({p[7:0], tag})) return;
    first = job_dst[{p[7:0], tag}];
    last = first + 40'(8 * job_dst_words[{p[7:0], tag}] - 1);
    if (job_dst_words[{p[7:0], tag}] == 0) return;
    foreach (resp_queue[i]) begin
      if (resp_queue[i].addr <= last && resp_queue[i].addr + 40'(8 * resp_queue[i].beats) > first)
        fail($sformatf("partition %0d tag %08h: record written before a result write response",
                       p, tag));
    end
    for (int i = 1; i < write_queue.size(); i++) begin
      if (write_queue[i].addr <= last &&
          write_queue[i].addr + 40'(8 * write_queue[i].beats) > first)
        fail($sformatf("partition %0d tag %08h: record written before its result data", p, tag));
    end
  endfunction
