// Bus model storage and request queues

package nbl_bfm_pkg;

  // Kinds of logged memory events
  localparam int unsigned EVENT_AR = 0;
  localparam int unsigned EVENT_R_LAST = 1;
  localparam int unsigned EVENT_AW = 2;
  localparam int unsigned EVENT_B = 3;
  localparam int unsigned EVENT_R_ERROR = 4;
  localparam int unsigned EVENT_B_ERROR = 5;
  localparam int unsigned EVENT_R_ERROR_TAKEN = 6;

  // Widest beat that the write record holds
  localparam int unsigned RECORD_BYTES = 16;

  typedef struct {
    logic [31:0] low;
    logic [31:0] high;
    logic [1:0] resp;
    bit on_write;
    int hits_left;
  } fault_t;

  typedef struct {
    longint unsigned cycle;
    int unsigned kind;
    logic [31:0] low;
    logic [31:0] high;
    int unsigned id;
    logic [1:0] resp;
  } log_t;

  // Address range, both ends inclusive
  typedef struct {
    logic [31:0] low;
    logic [31:0] high;
  } range_t;

  // A write beat as stored: when W valid rose, when it was taken, where it went
  typedef struct {
    longint unsigned presented;
    longint unsigned taken;
    logic [31:0] addr;
    logic [RECORD_BYTES-1:0] strb;
    logic [RECORD_BYTES*8-1:0] data;
    int unsigned burst;
  } beat_record_t;

  // A write burst as accepted on AW, with the beats it received
  typedef struct {
    longint unsigned accepted;
    longint unsigned last_beat;
    logic [31:0] addr;
    int unsigned len;
    int unsigned beats;
    int unsigned id;
    logic [1:0] resp;
  } burst_record_t;

  // Host memory window with planted errors and a transfer log
  class nbl_host_memory;
    logic [31:0] base;
    int unsigned size;
    byte unsigned contents[];
    fault_t faults[$];
    log_t events[$];
    longint unsigned cycle = 0;

    // Write record, kept only while record_writes is set
    bit record_writes = 1'b0;
    beat_record_t beats_written[$];
    burst_record_t bursts_written[$];

    // Contents at the last snapshot
    byte unsigned snapshot[];

    function new(logic [31:0] window_base, int unsigned window_size);
      base = window_base;
      size = window_size;
      contents = new[size];
      foreach (contents[i]) contents[i] = pattern(base + 32'(i));
    endfunction

    // Background contents: distinct bytes at neighbouring addresses
    function byte unsigned pattern(logic [31:0] addr);
      logic [31:0] mixed;
      mixed = addr * 32'h9E37_79B1;
      return mixed[31:24] ^ addr[7:0];
    endfunction

    function bit inside_window(logic [31:0] addr);
      return addr >= base && addr - base < size;
    endfunction

    function byte unsigned read_byte(logic [31:0] addr);
      if (!inside_window(addr)) return 8'h00;
      return contents[addr-base];
    endfunction

    function void write_byte(logic [31:0] addr, byte unsigned value);
      if (inside_window(addr)) contents[addr-base] = value;
    endfunction

    function void fill_pattern(logic [31:0] addr, int unsigned bytes);
      for (int unsigned b = 0; b < bytes; b++) write_byte(addr + b, pattern(addr + b));
    endfunction

    function void fill_value(logic [31:0] addr, int unsigned bytes, byte unsigned value);
      for (int unsigned b = 0; b < bytes; b++) write_byte(addr + b, value);
    endfunction

    // Error injection: every beat that touches the range gets the response
    function void add_fault(logic [31:0] low, logic [31:0] high, logic [1:0] resp, bit on_write,
                            int hits = -1);
      fault_t fault;
      fault.low = low;
      fault.high = high;
      fault.resp = resp;
      fault.on_write = on_write;
      fault.hits_left = hits;
      faults.push_back(fault);
    endfunction

    function void clear_faults();
      faults.delete();
    endfunction

    // Whether a planted error covers a range, spending no hit
    function bit covers_fault(logic [31:0] low, logic [31:0] high, bit on_write);
      foreach (faults[i]) begin
        if (faults[i].on_write == on_write && faults[i].hits_left != 0 && faults[i].low <= high &&
            low <= faults[i].high)
          return 1'b1;
      end
      return 1'b0;
    endfunction

    // Return the planted error that covers a range, spending one hit
    function logic [1:0] fault_for(logic [31:0] low, logic [31:0] high, bit on_write);
      if (!inside_window(low) || !inside_window(high)) return nbl_pkg::AXI_RESP_DECERR;
      foreach (faults[i]) begin
        if (faults[i].on_write == on_write && faults[i].hits_left != 0 && faults[i].low <= high &&
            low <= faults[i].high) begin
          if (faults[i].hits_left > 0) faults[i].hits_left--;
          return faults[i].resp;
        end
      end
      return nbl_pkg::AXI_RESP_OKAY;
    endfunction

    // Transfer log
    function void log_event(int unsigned kind, logic [31:0] low, logic [31:0] high, int unsigned id,
                            logic [1:0] resp);
      log_t entry;
      entry.cycle = cycle;
      entry.kind = kind;
      entry.low = low;
      entry.high = high;
      entry.id = id;
      entry.resp = resp;
      events.push_back(entry);
    endfunction

    function void clear_log();
      events.delete();
    endfunction

    function longint first_event(int unsigned kind, logic [31:0] low, logic [31:0] high);
      foreach (events[i]) begin
        if (events[i].kind == kind && events[i].low <= high && low <= events[i].high)
          return events[i].cycle;
      end
      return -1;
    endfunction

    function longint last_event(int unsigned kind, logic [31:0] low, logic [31:0] high);
      for (int i = events.size() - 1; i >= 0; i--) begin
        if (events[i].kind == kind && events[i].low <= high && low <= events[i].high)
          return events[i].cycle;
      end
      return -1;
    endfunction

    function int unsigned count_events(int unsigned kind, logic [31:0] low, logic [31:0] high);
      int unsigned count = 0;
      foreach (events[i]) begin
        if (events[i].kind == kind && events[i].low <= high && low <= events[i].high) count++;
      end
      return count;
    endfunction

    function longint first_read(logic [31:0] low, logic [31:0] high);
      return first_event(EVENT_AR, low, high);
    endfunction

    function longint last_read_done(logic [31:0] low, logic [31:0] high);
      return last_event(EVENT_R_LAST, low, high);
    endfunction

    function longint first_write(logic [31:0] low, logic [31:0] high);
      return first_event(EVENT_AW, low, high);
    endfunction

    function longint last_write(logic [31:0] low, logic [31:0] high);
      return last_event(EVENT_AW, low, high);
    endfunction

    function int unsigned count_reads(logic [31:0] low, logic [31:0] high);
      return count_events(EVENT_AR, low, high);
    endfunction

    function int unsigned count_writes(logic [31:0] low, logic [31:0] high);
      return count_events(EVENT_AW, low, high);
    endfunction

    // Start the write record afresh
    function void start_write_record();
      beats_written.delete();
      bursts_written.delete();
      record_writes = 1'b1;
    endfunction

    function void stop_write_record();
      record_writes = 1'b0;
    endfunction

    // Record a burst on AW; returns its index in the record, or -1 when not recording
    function int record_burst(logic [31:0] addr, int unsigned len, int unsigned id,
                              logic [1:0] resp);
      burst_record_t burst;
      if (!record_writes) return -1;
      burst.accepted = cycle;
      burst.last_beat = 0;
      burst.addr = addr;
      burst.len = len;
      burst.beats = 0;
      burst.id = id;
      burst.resp = resp;
      bursts_written.push_back(burst);
      return bursts_written.size() - 1;
    endfunction

    // Record a beat of a recorded burst
    function void record_beat(int burst, logic [31:0] addr, logic [RECORD_BYTES-1:0] strb,
                              logic [RECORD_BYTES*8-1:0] data, longint unsigned presented,
                              longint unsigned taken);
      beat_record_t beat;
      if (burst < 0 || burst >= bursts_written.size()) return;
      beat.presented = presented;
      beat.taken = taken;
      beat.addr = addr;
      beat.strb = strb;
      beat.data = data;
      beat.burst = burst;
      beats_written.push_back(beat);
      bursts_written[burst].beats++;
      bursts_written[burst].last_beat = taken;
    endfunction

    function bit in_ranges(logic [31:0] addr, ref range_t ranges[$]);
      foreach (ranges[i]) if (addr >= ranges[i].low && addr <= ranges[i].high) return 1'b1;
      return 1'b0;
    endfunction

    // Bytes of recorded beats with their strobe set outside the ranges; the first one as text
    function int unsigned strobed_outside(ref range_t ranges[$], output string first);
      int unsigned count = 0;
      first = "";
      foreach (beats_written[i]) begin
        for (int unsigned b = 0; b < RECORD_BYTES; b++) begin
          if (beats_written[i].strb[b] && !in_ranges(beats_written[i].addr + b, ranges)) begin
            if (count == 0)
              first = $sformatf(
                  "byte %h written in cycle %0d", beats_written[i].addr + b, beats_written[i].taken
              );
            count++;
          end
        end
      end
      return count;
    endfunction

    // Copy the whole window, to compare with later
    function void take_snapshot();
      snapshot = contents;
    endfunction

    // Bytes that differ from the snapshot outside the ranges; the first one as text
    function int unsigned changed_outside(ref range_t ranges[$], output string first);
      int unsigned count = 0;
      first = "";
      if (snapshot.size() != contents.size()) begin
        first = "no snapshot taken";
        return 1;
      end
      foreach (contents[i]) begin
        if (contents[i] != snapshot[i] && !in_ranges(base + 32'(i), ranges)) begin
          if (count == 0)
            first = $sformatf("byte %h reads %h, was %h", base + 32'(i), contents[i], snapshot[i]);
          count++;
        end
      end
      return count;
    endfunction
  endclass

  typedef struct {
    bit write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
  } lite_request_t;

  // AXI4-Lite requests in order of arrival, and their results by ticket
  class nbl_lite_port;
    lite_request_t pending[$];
    int unsigned next_ticket = 0;
    int unsigned done_tickets = 0;
    logic [31:0] result_data[int unsigned];
    logic [1:0] result_resp[int unsigned];
    bit result_aborted[int unsigned];
    longint unsigned aborted = 0;

    function int unsigned enqueue(bit is_write, logic [11:0] addr, logic [31:0] data,
                                  logic [3:0] strb);
      lite_request_t request;
      request.write = is_write;
      request.addr  = addr;
      request.data  = data;
      request.strb  = strb;
      pending.push_back(request);
      next_ticket++;
      return next_ticket - 1;
    endfunction

    // Wait for a ticket, then hand back its result
    task automatic finish(input int unsigned ticket, output logic [31:0] data,
                          output logic [1:0] resp, output bit was_aborted);
      wait (done_tickets > ticket);
      data = result_data[ticket];
      resp = result_resp[ticket];
      was_aborted = result_aborted[ticket];
      result_data.delete(ticket);
      result_resp.delete(ticket);
      result_aborted.delete(ticket);
    endtask

    task automatic access (input bit is_write, input logic [11:0] addr, input logic [31:0] wdata,
                           input logic [3:0] strb, output logic [31:0] rdata,
                           output logic [1:0] resp, output bit was_aborted);
      finish(enqueue(is_write, addr, wdata, strb), rdata, resp, was_aborted);
    endtask

    function void complete(logic [31:0] data, logic [1:0] resp, bit was_aborted);
      result_data[done_tickets] = data;
      result_resp[done_tickets] = resp;
      result_aborted[done_tickets] = was_aborted;
      done_tickets++;
      void'(pending.pop_front());
    endfunction

    // Drop every request made before or during reset
    function void abandon();
      while (pending.size() > 0) begin
        complete('0, 2'b11, 1'b1);
        aborted++;
      end
    endfunction
  endclass

endpackage
