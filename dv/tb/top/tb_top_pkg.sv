// Top-level testbench scoreboard

package tb_top_pkg;

  // Host memory map
  localparam logic [31:0] MEM_BASE = 32'h8000_0000;
  localparam int unsigned MEM_SIZE = 32'h0100_0000;
  localparam logic [31:0] SQ_ADDR = 32'h8000_0000;
  localparam logic [31:0] CQ_ADDR = 32'h8000_8000;
  localparam logic [31:0] HEAP_BASE = 32'h8001_0000;
  localparam logic [31:0] HEAP_END = 32'h80F0_0000;
  localparam int unsigned GUARD = 16;

  // Field values
  localparam logic [31:0] ID_VALUE = 32'h4E42_4C12;
  localparam int unsigned DECODE = 0;
  localparam int unsigned ENCODE = 1;
  localparam int unsigned OK = 0;
  localparam int unsigned MAX_ITER = 1;
  localparam int unsigned AXI_ERR = 2;
  localparam int unsigned BAD_CODE = 3;
  localparam int unsigned LOAD_IDLE = 0;
  localparam int unsigned LOAD_BUSY = 1;
  localparam int unsigned LOAD_OK = 2;
  localparam int unsigned LOAD_BAD = 3;
  localparam logic [31:0] INT_COMPLETION = 32'h1;
  localparam logic [31:0] INT_ERROR = 32'h2;
  localparam logic [31:0] INT_LOAD = 32'h4;
  localparam logic [31:0] ERR_FETCH = 32'h1;
  localparam logic [31:0] ERR_COMPLETION = 32'h2;
  localparam logic [1:0] RESP_OKAY = nbl_pkg::AXI_RESP_OKAY;
  localparam logic [1:0] RESP_SLVERR = nbl_pkg::AXI_RESP_SLVERR;
  localparam logic [1:0] RESP_DECERR = nbl_pkg::AXI_RESP_DECERR;

  typedef struct {
    string dir;
    int unsigned p;
    int unsigned q;
    int unsigned z;
    int unsigned rows;
    int unsigned cols;
    int unsigned n;
    int unsigned k;
    int unsigned nm;
    logic [31:0] geom;
    int unsigned table_at;
    int unsigned table_count;
    int unsigned first_job;
    int unsigned jobs;
  } case_t;

  // A job as submitted, with what the model expects of it
  typedef struct {
    int unsigned tag;
    int job;
    int unsigned op;
    int unsigned slot;
    bit et;
    bit combine;
    int unsigned max_iter;
    int unsigned punct_cols;
    int unsigned short_syms;
    int unsigned status;
    int unsigned iterations;
    int unsigned changed;
    bit check_data;
    bit check_harq;
    logic [31:0] in_addr;
    int unsigned in_bytes;
    logic [31:0] harq_addr;
    int unsigned harq_bytes;
    logic [31:0] out_addr;
    int unsigned out_bytes;
    longint unsigned submit_cycle;
    longint unsigned done_cycle;
    int unsigned got_status;
    bit exact;
    bit has_sent;
    bit rtl_sent_word;
    bit model_sent_word;
  } expect_t;

  // Read a hex file with comment lines, one value per line
  function automatic int read_hex(string path, ref logic [31:0] words[$]);
    int fd;
    string line;
    logic [31:0] value;
    words.delete();
    fd = $fopen(path, "r");
    if (fd == 0) return -1;
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() < 1 || line[0] == "/" || line[0] == "\n") continue;
      if ($sscanf(line, "%h", value) == 1) words.push_back(value);
    end
    $fclose(fd);
    return words.size();
  endfunction

  // Pass and fail tally with progress lines
  class tb_report;
    int unsigned passed = 0;
    int unsigned failed = 0;
    longint unsigned cycle = 0;
    string test_name = "";

    function void check(bit condition, string text);
      if (condition) begin
        passed++;
      end else begin
        failed++;
        $display("[%0d] FAIL: %s", cycle, text);
        $fflush();
      end
    endfunction

    function void note(string text);
      $display("[%0d] %s: %s", cycle, test_name, text);
      $fflush();
    endfunction
  endclass

  // Model cases, the jobs in flight and their checks
  class tb_scoreboard;
    tb_report report;
    nbl_bfm_pkg::nbl_host_memory host;

    case_t cases[$];
    logic [31:0] table_words[$];
    logic [31:0] job_word[$];
    int unsigned job_case[$];
    int unsigned job_short[$];
    logic [31:0] job_expect[$];
    int unsigned job_llr_at[$];
    int unsigned job_out_at[$];
    int unsigned job_info_at[$];
    int unsigned job_staged_at[$];
    int job_harq_out_at[$];
    int job_sent_at[$];
    byte unsigned llr_pool[$];
    byte unsigned out_pool[$];
    byte unsigned info_pool[$];
    byte unsigned staged_pool[$];
    byte unsigned harq_out_pool[$];
    byte unsigned sent_pool[$];

    expect_t expected[$];
    expect_t finished[$];
    logic [31:0] heap_next;
    int unsigned records_seen = 0;

    // Cover counters of decodes that matched the model
    int unsigned lanes = 8;
    int unsigned punctured_decodes = 0;
    int unsigned shortened_decodes = 0;
    int unsigned tied_decodes = 0;
    int unsigned lanes_wide_decodes = 0;
    int unsigned eight_layer_decodes = 0;
    int unsigned nm = 16;
    int unsigned nm_eff_below_nm_decodes = 0;
    int unsigned ties_all_256_decodes = 0;
    int unsigned field_decodes[9];
    int unsigned field_encodes[9];

    function new(tb_report report_handle, nbl_bfm_pkg::nbl_host_memory host_handle);
      report = report_handle;
      host = host_handle;
      heap_next = HEAP_BASE;
    endfunction

    function void append_bytes(ref byte unsigned pool[$], input logic [31:0] words[$]);
      foreach (words[i]) pool.push_back(words[i][7:0]);
    endfunction

    // Read a case folder written by the model; -1 when a file is missing or short
    function int load_case(string dir);
      case_t entry;
      logic [31:0] words[$];
      logic [31:0] jobs[$];
      logic [31:0] shorts[$];
      logic [31:0] expects[$];
      int unsigned llr_at;
      int unsigned out_at;
      int unsigned info_at;
      int unsigned staged_at;
      int harq_out_at;
      int sent_at;
      int unsigned llr_base;
      int unsigned out_base;
      int unsigned info_base;
      int unsigned staged_base;
      int unsigned harq_out_base;
      int unsigned sent_base;
      entry.dir = dir;
      if (read_hex({dir, "/geom.hex"}, words) != 1) begin
        report.check(1'b0, $sformatf("case %s: geom.hex missing", dir));
        return -1;
      end
      entry.geom = words[0];
      entry.p = words[0][3:0];
      entry.q = 1 << entry.p;
      entry.z = words[0][13:8];
      entry.rows = words[0][19:16];
      entry.cols = words[0][29:24];
      entry.n = entry.cols * entry.z;
      entry.k = (entry.cols - entry.rows) * entry.z;
      if (read_hex({dir, "/nm.hex"}, words) != 1) begin
        report.check(1'b0, $sformatf("case %s: nm.hex missing", dir));
        return -1;
      end
      entry.nm = words[0];
      if (read_hex({dir, "/code.hex"}, words) <= 0) begin
        report.check(1'b0, $sformatf("case %s: code.hex missing", dir));
        return -1;
      end
      entry.table_at = table_words.size();
      entry.table_count = words.size();
      foreach (words[i]) table_words.push_back(words[i]);
      if (read_hex(
              {dir, "/jobs.hex"}, jobs
          ) <= 0 || read_hex(
              {dir, "/short.hex"}, shorts
          ) != jobs.size() || read_hex(
              {dir, "/expect.hex"}, expects
          ) != jobs.size()) begin
        report.check(1'b0, $sformatf(
                     "case %s: jobs.hex, short.hex or expect.hex missing or short", dir));
        return -1;
      end
      llr_base = llr_pool.size();
      out_base = out_pool.size();
      info_base = info_pool.size();
      staged_base = staged_pool.size();
      harq_out_base = harq_out_pool.size();
      sent_base = sent_pool.size();
      void'(read_hex({dir, "/llr.hex"}, words));
      append_bytes(llr_pool, words);
      void'(read_hex({dir, "/out.hex"}, words));
      append_bytes(out_pool, words);
      void'(read_hex({dir, "/info.hex"}, words));
      append_bytes(info_pool, words);
      void'(read_hex({dir, "/staged.hex"}, words));
      append_bytes(staged_pool, words);
      void'(read_hex({dir, "/harq_out.hex"}, words));
      append_bytes(harq_out_pool, words);

      // Read the information sent, which only replay frames carry
      void'(read_hex({dir, "/tx_info.hex"}, words));
      append_bytes(sent_pool, words);
      entry.first_job = job_word.size();
      entry.jobs = jobs.size();
      llr_at = llr_base;
      out_at = out_base;
      info_at = info_base;
      staged_at = staged_base;
      harq_out_at = harq_out_pool.size() > harq_out_base ? int'(harq_out_base) : -1;
      sent_at = sent_pool.size() > sent_base ? int'(sent_base) : -1;

      // Lay out each job's records
      foreach (jobs[j]) begin
        int unsigned sent;
        int unsigned kept;
        sent = entry.n - jobs[j][21:16] * entry.z - shorts[j];
        kept = entry.k - shorts[j];
        job_word.push_back(jobs[j]);
        job_case.push_back(cases.size());
        job_short.push_back(shorts[j]);
        job_expect.push_back(expects[j]);
        job_llr_at.push_back(llr_at);
        job_out_at.push_back(out_at);
        job_info_at.push_back(info_at);
        job_staged_at.push_back(staged_at);
        job_harq_out_at.push_back(jobs[j][0] == 1'b0 ? harq_out_at : -1);
        job_sent_at.push_back(jobs[j][0] == 1'b0 ? sent_at : -1);
        if (jobs[j][0] == 1'b0) begin
          llr_at += sent * entry.p;
          staged_at += entry.n * entry.p;
          if (harq_out_at >= 0) harq_out_at += entry.n * entry.p;
          if (sent_at >= 0) sent_at += kept;
          out_at += kept;
        end else begin
          info_at += kept;
          out_at += sent;
        end
      end
      if (llr_at != llr_pool.size() || out_at != out_pool.size() || info_at != info_pool.size() ||
          staged_at != staged_pool.size() || (harq_out_at >= 0 && harq_out_at != harq_out_pool.size()) ||
          (sent_at >= 0 && sent_at != sent_pool.size())) begin
        report.check(1'b0, $sformatf("case %s: data files do not match the job list", dir));
        return -1;
      end
      cases.push_back(entry);
      report.note($sformatf(
                  "case %s: GF(%0d) Z=%0d %0dx%0d, NM %0d, %0d jobs",
                  dir,
                  entry.q,
                  entry.z,
                  entry.rows,
                  entry.cols,
                  entry.nm,
                  entry.jobs
                  ));
      return cases.size() - 1;
    endfunction

    function int unsigned job_of(int c, int unsigned index);
      return cases[c].first_job + index;
    endfunction

    function int unsigned transmitted(int unsigned job);
      case_t entry;
      entry = cases[job_case[job]];
      return entry.n - job_word[job][21:16] * entry.z - job_short[job];
    endfunction


    // Heap of buffers at random byte offsets, with guard bytes around each
    function logic [31:0] alloc(int unsigned bytes);
      logic [31:0] addr;
      if (heap_next + bytes + 3 * GUARD + 16 > HEAP_END) heap_next = HEAP_BASE;
      addr = heap_next + GUARD + $urandom_range(15);
      heap_next = (addr + bytes + GUARD + 15) & ~32'hF;
      return addr;
    endfunction

    // Prepare a case job for a slot: buffers and expectations, nothing written yet
    function expect_t prepare_job(int unsigned job, int unsigned slot, bit use_harq = 1'b0);
      expect_t entry;
      case_t code;
      logic [31:0] word;
      code = cases[job_case[job]];
      word = job_word[job];
      entry.tag = 0;
      entry.job = job;
      entry.op = word[0];
      entry.slot = slot;
      entry.et = word[1];
      entry.combine = word[2];
      entry.max_iter = word[15:8];
      entry.punct_cols = word[21:16];
      entry.short_syms = job_short[job];
      entry.status = job_expect[job][1:0];
      entry.iterations = job_expect[job][15:8];
      entry.changed = job_expect[job][31:16];
      entry.check_data = 1'b1;
      entry.check_harq = use_harq;
      entry.harq_addr = 0;
      entry.harq_bytes = 0;
      if (entry.op == DECODE) begin
        entry.in_bytes  = transmitted(job) * code.p;
        entry.out_bytes = code.k - entry.short_syms;
        if (use_harq || entry.combine) begin
          entry.harq_bytes = code.n * code.p;
          entry.harq_addr  = alloc(entry.harq_bytes);
        end
      end else begin
        entry.in_bytes  = code.k - entry.short_syms;
        entry.out_bytes = transmitted(job);
      end
      entry.in_addr = alloc(entry.in_bytes);
      entry.out_addr = alloc(entry.out_bytes);
      entry.submit_cycle = 0;
      entry.done_cycle = 0;
      entry.has_sent = entry.op == DECODE && job_sent_at[job] >= 0;
      entry.rtl_sent_word = 1'b0;
      entry.model_sent_word = 1'b0;
      return entry;
    endfunction


    // Write a job's input into host memory, with the bits that the block ignores set at random
    function void stage(expect_t entry);
      if (entry.job >= 0) begin
        int unsigned job;
        job = entry.job;
        for (int unsigned i = 0; i < entry.in_bytes; i++) begin
          byte unsigned value;
          if (entry.op == DECODE) value = {2'($urandom), llr_pool[job_llr_at[job]+i][5:0]};
          else
            value = info_pool[job_info_at[job]+i] | (8'($urandom) & ~8'((1 << cases[job_case[job]].p) - 1));
          host.write_byte(entry.in_addr + i, value);
        end
      end
      host.fill_pattern(entry.out_addr - GUARD, entry.out_bytes + 2 * GUARD);
      if (entry.harq_addr != 0 && !entry.combine)
        host.fill_pattern(entry.harq_addr - GUARD, entry.harq_bytes + 2 * GUARD);
    endfunction

    // Compare a buffer in host memory with model bytes; returns the first mismatch as text
    function string compare_bytes(logic [31:0] addr, ref byte unsigned pool[$],
                                  input int unsigned at, input int unsigned count,
                                  input bit sign_extend);
      int unsigned errors = 0;
      string first = "";
      for (int unsigned i = 0; i < count; i++) begin
        byte unsigned want;
        byte unsigned got;
        want = pool[at+i];
        if (sign_extend) want = {{2{want[5]}}, want[5:0]};
        got = host.read_byte(addr + i);
        if (got != want) begin
          if (errors == 0) first = $sformatf("byte %0d reads %h, model %h", i, got, want);
          errors++;
        end
      end
      if (errors == 0) return "";
      return $sformatf("%0d of %0d bytes differ, first %s", errors, count, first);
    endfunction

    function bit same_bytes(ref byte unsigned pool[$], input int unsigned at,
                            ref byte unsigned other[$], input int unsigned other_at,
                            input int unsigned count);
      for (int unsigned i = 0; i < count; i++) if (pool[at+i] != other[other_at+i]) return 1'b0;
      return 1'b1;
    endfunction

    function string check_guards(logic [31:0] addr, int unsigned bytes);
      for (int unsigned i = 0; i < GUARD; i++) begin
        if (host.read_byte(addr - GUARD + i) != host.pattern(addr - GUARD + i))
          return $sformatf("byte %0d before the buffer was written", GUARD - i);
        if (host.read_byte(addr + bytes + i) != host.pattern(addr + bytes + i))
          return $sformatf("byte %0d after the buffer was written", i);
      end
      return "";
    endfunction

    function string status_name(int unsigned status);
      case (status)
        OK: return "OK";
        MAX_ITER: return "MAX_ITER";
        AXI_ERR: return "AXI_ERR";
        default: return "BAD_CODE";
      endcase
    endfunction

    // Count the corner cases that a matching decode went through
    function void count_decode(expect_t entry);
      case_t code;
      int unsigned p;
      code = cases[job_case[entry.job]];
      p = code.p;
      if (entry.punct_cols != 0) punctured_decodes++;
      if (entry.short_syms != 0) shortened_decodes++;
      if (code.z == lanes) lanes_wide_decodes++;
      if (code.rows == 8) eight_layer_decodes++;
      field_decodes[p]++;
      if (code.q < nm) nm_eff_below_nm_decodes++;

      // A punctured symbol reads zero bit LLRs, so all 256 symbols of a GF(256) vector tie at init
      if (code.q == 256 && entry.punct_cols != 0) ties_all_256_decodes++;

      // Find a transmitted symbol whose bit LLRs are all zero, so all q symbols tie
      for (int unsigned s = 0; s < entry.in_bytes / p; s++) begin
        bit all_zero;
        all_zero = 1'b1;
        for (int unsigned b = 0; b < p; b++)
        if (llr_pool[job_llr_at[entry.job]+s*p+b][5:0] != 0) all_zero = 1'b0;
        if (all_zero) begin
          tied_decodes++;
          if (code.q == 256 && entry.punct_cols == 0) ties_all_256_decodes++;
          break;
        end
      end
    endfunction

    // Check one completion record against the oldest job in flight
    function void record(byte unsigned record[16], int unsigned index);
      expect_t entry;
      string problems;
      string text;
      int unsigned tag;
      int unsigned status;
      int unsigned iterations;
      int unsigned changed;
      tag = {record[1], record[0]};
      status = record[2];
      iterations = record[3];
      changed = {record[5], record[4]};
      records_seen++;
      if (expected.size() == 0) begin
        report.check(1'b0, $sformatf(
                     "record %0d at ring index %0d carries tag %h but no job is waiting",
                     records_seen,
                     index,
                     tag
                     ));
        return;
      end
      entry = expected.pop_front();
      entry.done_cycle = host.last_write(CQ_ADDR + 32'(16 * index), CQ_ADDR + 32'(16 * index) + 15);
      problems = "";
      if (tag != entry.tag)
        problems = {problems, $sformatf(" tag %h (out of order or repeated)", tag)};
      if (status != entry.status)
        problems = {
          problems,
          $sformatf(" status %s, expected %s", status_name(status), status_name(entry.status))
        };
      if (entry.op == DECODE && entry.status <= MAX_ITER) begin
        if (iterations != entry.iterations)
          problems = {
            problems, $sformatf(" iterations %0d, expected %0d", iterations, entry.iterations)
          };
        if (changed != entry.changed)
          problems = {
            problems, $sformatf(" symbols changed %0d, expected %0d", changed, entry.changed)
          };
      end else if (iterations != 0 || changed != 0) begin
        problems = {
          problems, $sformatf(" iterations %0d and changed %0d, expected 0", iterations, changed)
        };
      end
      if (record[2][7:2] != 0 || record[6] != 0 || record[7] != 0 || record[8][7:1] != 0)
        problems = {problems, " reserved bits set"};
      for (int unsigned b = 9; b < 16; b++)
      if (record[b] != 0) problems = {problems, $sformatf(" byte %0d set", b)};

      // Output, codeword and HARQ data
      if (entry.job >= 0 && entry.check_data && status == entry.status && status <= MAX_ITER) begin
        text =
            compare_bytes(entry.out_addr, out_pool, job_out_at[entry.job], entry.out_bytes, 1'b0);
        if (text != "")
          problems = {problems, entry.op == DECODE ? " output: " : " codeword: ", text};
        text = check_guards(entry.out_addr, entry.out_bytes);
        if (text != "") problems = {problems, " output guard: ", text};
        if (entry.check_harq && entry.harq_addr != 0) begin
          // Take the write-back from the model's HARQ buffer where the case has one, else from the staged LLRs
          if (job_harq_out_at[entry.job] >= 0)
            text = compare_bytes(
                entry.harq_addr, harq_out_pool, job_harq_out_at[entry.job], entry.harq_bytes, 1'b0
            );
          else
            text = compare_bytes(
                entry.harq_addr, staged_pool, job_staged_at[entry.job], entry.harq_bytes, 1'b1
            );
          if (text != "") problems = {problems, " HARQ: ", text};
          text = check_guards(entry.harq_addr, entry.harq_bytes);
          if (text != "") problems = {problems, " HARQ guard: ", text};
        end
      end

      // A refused job moves no data
      if (entry.status == BAD_CODE) begin
        if (host.count_reads(entry.in_addr, entry.in_addr + entry.in_bytes - 1) != 0)
          problems = {problems, " input read"};
        if (host.count_writes(entry.out_addr, entry.out_addr + entry.out_bytes - 1) != 0)
          problems = {problems, " output written"};
      end
      report.check(problems == "", $sformatf(
                   "tag %h (%s job %0d of %s, slot %0d):%s",
                   entry.tag,
                   entry.op == DECODE ? "DECODE" : "ENCODE",
                   entry.job >= 0 ? entry.job - cases[job_case[entry.job]].first_job : -1,
                   entry.job >= 0 ? cases[job_case[entry.job]].dir : "none",
                   entry.slot,
                   problems
                   ));
      if (problems == "" && entry.job >= 0 && entry.op == DECODE && status <= MAX_ITER)
        count_decode(entry);
      if (problems == "" && entry.job >= 0 && entry.op == ENCODE && status == OK)
        field_encodes[cases[job_case[entry.job]].p]++;
      if (problems == "") begin
        report.note($sformatf(
                    "tag %h %s %s, %0d iterations, %0d changed, done at cycle %0d",
                    entry.tag,
                    entry.op == DECODE ? "DECODE" : "ENCODE",
                    status_name(
                        status
                    ),
                    iterations,
                    changed,
                    entry.done_cycle
                    ));
      end

      // Compare the block's and the model's words with the information sent
      if (entry.has_sent && status <= MAX_ITER)
        entry.rtl_sent_word = compare_bytes(
            entry.out_addr, sent_pool, job_sent_at[entry.job], entry.out_bytes, 1'b0
        ) == "";
      if (entry.has_sent && entry.status <= MAX_ITER)
        entry.model_sent_word = same_bytes(
            out_pool, job_out_at[entry.job], sent_pool, job_sent_at[entry.job], entry.out_bytes
        );
      entry.got_status = status;
      entry.exact = problems == "";
      finished.push_back(entry);
    endfunction


  endclass

endpackage
