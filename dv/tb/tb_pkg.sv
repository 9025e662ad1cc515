// Job tracking and ordering checks of the top-level testbench.
package tb_pkg;
  import rwb_bfm_pkg::*;

  localparam int ADDR_W = 40;
  localparam longint unsigned ADDRESS_MASK = (64'd1 << ADDR_W) - 1;
  localparam int DESCRIPTOR_BYTES = 256;
  localparam int DESCRIPTOR_BEATS = 16;
  localparam int RECORD_BYTES = 32;
  localparam int MAX_CANDIDATES = 48;
  localparam int MAX_RNTIS = 8;
  localparam int MAX_CCES = 128;

  typedef struct {
    int unsigned     index;
    bit              header_ok;       // accepted header, one record per candidate
    bit              status_ok;       // aligned status address, a status record follows
    longint unsigned result_address;
    longint unsigned status_address;
    int unsigned     candidates;
    bit              pbch;            // the entries are PBCH blocks
    logic [15:0]     tag;
    longint unsigned cycle_budget;
    logic [7:0]      occasion;
    longint unsigned fetch_cycle;     // descriptor read request
  } job_t;

  // Only the fields that decide which addresses a job may write, and its budget, are decoded.
  function automatic job_t decode_descriptor(int unsigned index, logic [127:0] words_0_3,
                                             logic [127:0] words_4_7);
    job_t job;
    logic [31:0] word_0 = words_0_3[31:0];
    logic [31:0] word_1 = words_0_3[63:32];
    int unsigned cces = int'(word_0[23:16]);
    int unsigned rntis = int'(word_1[3:0]);
    bit pbch = word_1[12];  // a PBCH job has no RNTI count to check

    job.index = index;
    job.tag = word_0[15:0];
    job.pbch = pbch;
    job.candidates = int'(word_0[31:24]);
    job.cycle_budget = longint'(words_0_3[95:64]);
    job.occasion = words_0_3[103:96];
    job.result_address = longint'(words_4_7[63:0]) & ADDRESS_MASK;
    job.status_address = longint'(words_4_7[127:64]) & ADDRESS_MASK;
    job.status_ok = job.status_address[4:0] == '0;
    job.header_ok = job.candidates >= 1 && job.candidates <= MAX_CANDIDATES &&
        (pbch || (rntis >= 1 && rntis <= MAX_RNTIS)) && cces >= 1 && cces <= MAX_CCES &&
        job.result_address[4:0] == '0;
    return job;
  endfunction

  class tb_job_checker;
    typedef enum {
      ROLE_RECORD,
      ROLE_STATUS,
      ROLE_STRAY
    } role_e;

    int unsigned errors;
    bit quiet_violations;  // count faults without $error
    bit check_split;  // hold record and status bursts to the fixed split
    int unsigned ring_entries = 1;
    longint unsigned ring_base;
    int unsigned head;  // oldest job whose status has not been answered
    int unsigned tail;
    job_t fetched[int unsigned];
    longint unsigned completions[$];  // answer cycle of each status since the reset
    int unsigned head_seen;  // completions that RING_HEAD has shown so far
    longint unsigned exit_bound;  // first write request of the last job completed since the reset
    bit exit_known;

    // Job in write-back
    int unsigned beat_writes[int unsigned];
    int unsigned records_open;
    int unsigned records_answered;
    longint unsigned last_record_answer;
    bit status_issued;
    int unsigned status_beats_answered;
    role_e roles[int unsigned];
    int unsigned role_beats[int unsigned];
    bit record_burst_seen;
    longint unsigned next_record_address;  // where the next record burst must start
    longint unsigned writeback_start;
    bit writeback_started;

    // Totals over the run
    job_t completed_jobs[$];
    int unsigned jobs_done;
    int unsigned records_done;
    int unsigned descriptor_reads;

    function void fail(string message);
      errors++;
      if (quiet_violations) $display("checker: expected violation: %s", message);
      else $error("checker: %s", message);
    endfunction

    function void reset();
      head = 0;
      tail = 0;
      fetched.delete();
      completions.delete();
      head_seen  = 0;
      exit_known = 1'b0;
      roles.delete();
      role_beats.delete();
      clear_job();
    endfunction

    function void clear_job();
      beat_writes.delete();
      records_open = 0;
      records_answered = 0;
      last_record_answer = 0;
      status_issued = 1'b0;
      status_beats_answered = 0;
      record_burst_seen = 1'b0;
      writeback_started = 1'b0;
    endfunction

    function void configure(longint unsigned base, int unsigned size_log2);
      ring_base = base & ADDRESS_MASK;
      ring_entries = 1 << size_log2;
    endfunction

    function void post(int unsigned new_tail);
      tail = new_tail % ring_entries;
    endfunction

    function int unsigned distance(int unsigned from, int unsigned to);
      return (to + ring_entries - from) % ring_entries;
    endfunction

    function int unsigned posted();
      return distance(head, tail);
    endfunction

    function bit in_area(longint unsigned address, longint unsigned base, longint unsigned bytes);
      return address >= base && address < base + bytes;
    endfunction

    function string area_note(longint unsigned address);
      int unsigned next = (head + 1) % ring_entries;
      if (posted() > 1 && fetched.exists(next)) begin
        if (fetched[next].header_ok && in_area(
                address, fetched[next].result_address, 64'(RECORD_BYTES * fetched[next].candidates)
            ))
          return $sformatf(", a record of job %0d before job %0d completed", next, head);
        if (in_area(address, fetched[next].status_address, 64'(RECORD_BYTES)))
          return $sformatf(", the status of job %0d before job %0d completed", next, head);
      end
      return "";
    endfunction

    // BUS EVENTS
    function void read_issue(bus_event_t item, logic [127:0] words_0_3, logic [127:0] words_4_7);
      longint unsigned offset = (longint'(item.address) - ring_base) & ADDRESS_MASK;
      longint unsigned entry = offset / 64'(DESCRIPTOR_BYTES);
      int unsigned index;
      descriptor_reads++;
      if (int'(item.beats) != DESCRIPTOR_BEATS)
        fail($sformatf(
             "descriptor read at %h of %0d beats, expected %0d",
             item.address,
             item.beats,
             DESCRIPTOR_BEATS
             ));
      if (offset % 64'(DESCRIPTOR_BYTES) != 0 || entry >= 64'(ring_entries)) begin
        fail($sformatf("read at %h is not a ring entry", item.address));
        return;
      end
      index = int'(entry);
      if (distance(head, index) >= posted())
        fail($sformatf("descriptor %0d read while head %0d tail %0d", index, head, tail));
      else if (distance(head, index) >= 2)
        fail($sformatf(
             "descriptor %0d read while jobs %0d and %0d are held",
             index,
             head,
             (head + 1) % ring_entries
             ));
      fetched[index] = decode_descriptor(index, words_0_3, words_4_7);
      fetched[index].fetch_cycle = item.issue_cycle;
    endfunction

    // BURST SPLIT
    // Record bursts follow one another from result_addr, each 16 beats or
    // fewer where the last record or a 4 KiB boundary comes first.
    function int unsigned record_burst_beats(job_t job, longint unsigned address);
      longint unsigned area_end = job.result_address + 64'(RECORD_BYTES * job.candidates);
      longint unsigned to_end = (area_end - address) / 16;
      longint unsigned to_page = (64'h1000 - (address & 64'hFFF)) / 16;
      longint unsigned beats = 16;
      if (to_end < beats) beats = to_end;
      if (to_page < beats) beats = to_page;
      return int'(beats);
    endfunction

    function void check_record_split(job_t job, bus_event_t item);
      int unsigned beats;
      if (!record_burst_seen) next_record_address = job.result_address;
      record_burst_seen = 1'b1;
      beats = record_burst_beats(job, next_record_address);
      if (longint'(item.address) != next_record_address || int'(item.beats) != beats)
        fail($sformatf(
             "job %0d record burst at %h of %0d beats, expected %h of %0d beats",
             head,
             item.address,
             item.beats,
             next_record_address,
             beats
             ));
      next_record_address = longint'(item.address) + 16 * longint'(item.beats);
    endfunction

    function void check_status_split(job_t job, bus_event_t item);
      if (longint'(item.address) != job.status_address || int'(item.beats) != RECORD_BYTES / 16)
        fail($sformatf(
             "job %0d status burst at %h of %0d beats, expected %h of %0d beats",
             head,
             item.address,
             item.beats,
             job.status_address,
             RECORD_BYTES / 16
             ));
    endfunction

    function void write_issue(bus_event_t item);
      job_t job;
      int unsigned record_beats = 0;
      int unsigned status_beats = 0;
      int unsigned stray_beats = 0;
      role_e role;

      if (posted() == 0 || !fetched.exists(head)) begin
        fail($sformatf("write at %h with no fetched job in write-back", item.address));
        roles[item.serial] = ROLE_STRAY;
        return;
      end
      job = fetched[head];
      if (!writeback_started) writeback_start = item.issue_cycle;
      writeback_started = 1'b1;

      for (int beat = 0; beat < item.beats; beat++) begin
        longint unsigned address = longint'(item.address) + 16 * beat;
        if (job.header_ok && in_area(
                address, job.result_address, 64'(RECORD_BYTES * job.candidates)
            )) begin
          int unsigned index = int'((address - job.result_address) / 16);
          record_beats++;
          if (status_issued)
            fail($sformatf("job %0d record %0d written after its status was issued", head, index / 2
                 ));
          if (beat_writes.exists(index)) begin
            beat_writes[index]++;
            fail($sformatf("job %0d record %0d line %0d written twice", head, index / 2, index % 2
                 ));
          end else begin
            beat_writes[index] = 1;
          end
        end else if (job.status_ok && in_area(address, job.status_address, 64'(RECORD_BYTES))) begin
          status_beats++;
        end else begin
          stray_beats++;
          if (stray_beats == 1)
            fail($sformatf(
                 "job %0d wrote %h outside its record and status areas%s",
                 head,
                 address,
                 area_note(
                     address
                 )
                 ));
        end
      end

      if (record_beats != 0 && status_beats != 0)
        fail($sformatf("burst at %h mixes records and status of job %0d", item.address, head));
      role = status_beats != 0 ? ROLE_STATUS : record_beats != 0 ? ROLE_RECORD : ROLE_STRAY;
      roles[item.serial] = role;
      role_beats[item.serial] = status_beats;
      if (check_split && role == ROLE_RECORD) check_record_split(job, item);
      if (check_split && role == ROLE_STATUS) check_status_split(job, item);

      if (role == ROLE_RECORD) records_open++;
      if (role == ROLE_STATUS && !status_issued) begin
        status_issued = 1'b1;
        if (records_open != 0)
          fail($sformatf(
               "job %0d status issued at cycle %0d with %0d record bursts unanswered",
               head,
               item.issue_cycle,
               records_open
               ));
        else if (last_record_answer >= item.issue_cycle && beat_writes.size() != 0)
          fail($sformatf(
               "job %0d status issued at cycle %0d, last record answered at %0d",
               head,
               item.issue_cycle,
               last_record_answer
               ));
        if (job.header_ok && beat_writes.size() != 2 * job.candidates)
          fail($sformatf(
               "job %0d status issued with %0d of %0d record lines written",
               head,
               beat_writes.size(),
               2 * job.candidates
               ));
      end
    endfunction

    function void write_answer(bus_event_t item);
      role_e role;
      if (!roles.exists(item.serial)) return;
      role = roles[item.serial];
      if (role == ROLE_RECORD) begin
        records_open--;
        records_answered++;
        last_record_answer = item.cycle;
      end else if (role == ROLE_STATUS) begin
        status_beats_answered += role_beats[item.serial];
        if (status_beats_answered >= RECORD_BYTES / 16) complete(item.cycle);
      end
      roles.delete(item.serial);
      role_beats.delete(item.serial);
    endfunction

    function void complete(longint unsigned cycle);
      if (fetched[head].header_ok) records_done += fetched[head].candidates;
      completions.push_back(cycle);
      completed_jobs.push_back(fetched[head]);
      exit_bound = writeback_start;
      exit_known = writeback_started;
      jobs_done++;
      head = (head + 1) % ring_entries;
      clear_job();
    endfunction

    // REGISTER OBSERVATIONS
    // A head value is accepted when some number of completed jobs, each
    // answered before the read was answered, leads to it.
    function void head_read(int unsigned value, longint unsigned answer_cycle);
      for (int unsigned n = head_seen; n <= completions.size(); n++) begin
        if (n > 0 && completions[n-1] >= answer_cycle) break;
        if (n % ring_entries == value) begin
          head_seen = n;
          return;
        end
      end
      fail($sformatf(
           "RING_HEAD read %0d at cycle %0d, but %0d status records were answered",
           value,
           answer_cycle,
           completions.size()
           ));
    endfunction

    function void job_done_read(longint unsigned answer_cycle);
      if (completions.size() == 0 || completions[0] >= answer_cycle)
        fail($sformatf(
             "IRQ_STATUS.JOB_DONE read set at cycle %0d before any status answer", answer_cycle));
    endfunction

    function void final_check(int unsigned ring_head);
      if (ring_head != head)
        fail($sformatf(
             "RING_HEAD is %0d at the end, %0d jobs completed on the bus",
             ring_head,
             completions.size()
             ));
      if (beat_writes.size() != 0 || status_issued)
        fail($sformatf(
             "job %0d wrote %0d record lines and never completed", head, beat_writes.size()));
      if (roles.size() != 0) fail($sformatf("%0d writes never answered", roles.size()));
    endfunction

  endclass

endpackage
