// Tests of the GF(256) build

// Model cases of the GF(256) build, all for NM 24
localparam string G256_CASE = "nm24_g256_r56";
localparam string G128_CASE = "nm24_g128_r56";
localparam string G64_NM24_CASE = "nm24_g64_r56";
localparam string PUNCT256_CASE = "nm24_punct_g256_z21";
localparam string SHORT256_CASE = "nm24_short_g256_z21";
localparam string RANK256_CASE = "nm24_rank_g256_z8_r1";
localparam string HARQ256_CASE = "nm24_harq_g256_z21";

typedef string name_list_t[$];

// Small codes of every field for small_codes on the GF(256) build
function automatic name_list_t fields256_cases();
  name_list_t names;
  names = '{
      "nm24_g16_z15",
      "nm24_g32_z31",
      "nm24_g64_z21",
      "nm24_g256_z21",
      "nm24_g128_z21",
      "nm24_g256_z8_r1",
      "nm24_g128_z8_r1",
      "nm24_g16_z8_r1",
      "nm24_g64_z8_r1",
      "nm24_tie_g256_z21",
      "nm24_et1_g256_z21"
  };
  return names;
endfunction

// Largest distance of the measured throughput from the model's prediction
localparam real THROUGHPUT_TOLERANCE = 0.02;

// Shortening that the test plan asks of the GF(256) build
localparam int unsigned SHORT256_SYMBOLS = 40;

// The GF(256) reference code on a build without GF(256): the commit is refused for its field, and jobs on the
// slot end BAD_CODE without moving data. A p of 12 to 15 is refused the same way.
task automatic test_gf256_refused();
  int c;
  int encodes;
  logic [31:0] load_status;
  logic [31:0] geom_before;
  logic [31:0] value;
  logic [31:0] table_words[$];
  logic [31:0] geom_words[$];
  logic [31:0] small_words[$];
  logic [31:0] field_geom;
  logic [7:0] stored;
  int first_range;
  expect_t entry;
  string table_file;
  fw.nbl_init();
  c = committed("core_g64_z21");
  encodes = committed("enc_g16_z8_r1");
  if (!case_fits(c) || !case_fits(encodes)) return;
  table_file = {cases_dir, "/codes/g256_r56.hex"};
  if (read_hex(
          table_file, table_words
      ) <= 0 || read_hex(
          {cases_dir, "/codes/g256_r56.geom"}, geom_words
      ) != 1) begin
    check(1'b0, "the model's g256_r56 table and geometry are readable");
    return;
  end
  check(geom_words[0][3:0] == 4'd8, $sformatf(
        "the model's g256_r56 geometry names GF(256) (%h)", geom_words[0]));

  // Load through the firmware call into an empty slot
  note("nbl_load_code(slot=2, gf=256, z=63, rows=4, cols=24) on an empty slot");
  fw.nbl_load_code(2, 256, 63, 4, 24, table_file, load_status);
  check(load_status[1:0] == LOAD_BAD && load_status[7:4] == 2 && load_status[9:8] == 2, $sformatf(
        "GF(256) load refused with FIELD (LOAD_STATUS %h)", load_status));
  fw.reg_read(REG_SLOT_GEOM + 12'd8, value);
  check(value == 0, $sformatf("SLOT_GEOM[2] stays empty (%h)", value));
  fw.reg_read(REG_INT_STATUS, value);
  check(value[2] == 1'b1, $sformatf("INT_STATUS.LOAD set by the refused commit (%h)", value));
  fw.reg_write(REG_INT_STATUS, INT_LOAD);

  // Jobs on the slot of the refused code
  note("DECODE and ENCODE on the slot of the refused code");
  entry = sb.prepare_job(sb.job_of(c, 0), 2);
  entry.status = BAD_CODE;
  fw.launch(entry);
  entry = sb.prepare_job(sb.job_of(encodes, 0), 2);
  entry.status = BAD_CODE;
  fw.launch(entry);
  fw.nbl_drain();

  // A slot with a GF(64) code keeps it, and its jobs decode with it
  fw.load_case_code(c, 1);
  fw.reg_read(REG_SLOT_GEOM + 12'd4, geom_before);
  note("commit of the model's g256_r56 words over the GF(64) code of slot 1");
  fw.nbl_load_table(1, geom_words[0], table_words, table_words.size(), load_status);
  check(load_status[1:0] == LOAD_BAD && load_status[7:4] == 2 && load_status[9:8] == 1, $sformatf(
        "GF(256) commit over a loaded slot refused with FIELD (LOAD_STATUS %h)", load_status));
  fw.reg_read(REG_SLOT_GEOM + 12'd4, value);
  check(value == geom_before, $sformatf("slot 1 keeps its code (%h, was %h)", value, geom_before));
  fw.launch(sb.prepare_job(sb.job_of(c, 2), 1));
  entry = sb.prepare_job(sb.job_of(c, 3), 2);
  entry.status = BAD_CODE;
  fw.launch(entry);
  fw.nbl_drain();

  // Commit a good GF(16) table with p of 12 to 15, whose low three bits name GF(16) to GF(128)
  small_words.delete();
  for (int unsigned i = 0; i < sb.cases[encodes].table_count; i++)
    small_words.push_back(sb.table_words[sb.cases[encodes].table_at+i]);
  for (int unsigned p = 12; p <= 15; p++) begin
    note($sformatf(
         "commit of the GF(16) table with p = %0d into the empty slot 2 and over slot 1", p));
    field_geom = {sb.cases[encodes].geom[31:4], 4'(p)};
    fw.refused_commit($sformatf("p = %0d into the empty slot 2", p), 2, field_geom, small_words,
                      small_words.size(), 2, 0, 1'b0);
    fw.refused_commit($sformatf("p = %0d over the GF(64) code of slot 1", p), 1, field_geom,
                      small_words, small_words.size(), 2, 0, 1'b0);
  end
  fw.reg_read(REG_SLOT_GEOM + 12'd8, value);
  check(value == 0, $sformatf("SLOT_GEOM[2] stays empty after p of 12 to 15 (%h)", value));
  fw.reg_read(REG_SLOT_GEOM + 12'd4, value);
  check(value == geom_before, $sformatf(
        "slot 1 keeps its GF(64) code after p of 12 to 15 (%h, was %h)", value, geom_before));

  // Jobs after those commits: the empty slot refuses them and slot 1 decodes with its code
  note("DECODE and ENCODE on slot 2 and a DECODE on slot 1 after the commits of p = 12 to 15");
  entry = sb.prepare_job(sb.job_of(encodes, 0), 2);
  entry.status = BAD_CODE;
  fw.launch(entry);
  entry = sb.prepare_job(sb.job_of(c, 4), 2);
  entry.status = BAD_CODE;
  fw.launch(entry);
  fw.launch(sb.prepare_job(sb.job_of(c, 1), 1));
  fw.nbl_drain();

  // Commit the g256_r56 words at p = GF_PMAX. An exponent with bit 14 or 15 set is stored as 63,
  // so the first entry with an exponent of q - 1 or above is refused with RANGE.
  first_range = -1;
  foreach (table_words[i]) begin
    stored = (table_words[i][15:14] != 2'b00) ? 8'd63 : table_words[i][15:8];
    if (first_range < 0 && int'(stored) >= (1 << PMAX) - 1) first_range = i;
  end
  check(first_range >= 0, "the g256_r56 table holds an exponent that GF_PMAX cannot take");
  note($sformatf(
       "commit of the g256_r56 words at p = %0d over slot 1, RANGE expected at entry %0d",
       PMAX,
       first_range
       ));
  field_geom = {geom_words[0][31:4], 4'(PMAX)};
  fw.refused_commit($sformatf("g256_r56 words at p = %0d", PMAX), 1, field_geom, table_words,
                    table_words.size(), 9, first_range, 1'b1);
  for (int unsigned i = 0; i < 8 && i < table_words.size(); i++) begin
    stored = (table_words[i][15:14] != 2'b00) ? 8'd63 : table_words[i][15:8];
    fw.reg_write(REG_CODE_INDEX, i);
    fw.reg_read(REG_CODE_DATA, value);
    check(value == {table_words[i][31:16], stored, table_words[i][7:0]}, $sformatf(
          "CODE_DATA entry %0d reads %h for the written %h", i, value, table_words[i]));
  end
  fw.launch(sb.prepare_job(sb.job_of(c, 5), 1));
  fw.nbl_drain();
  fw.end_checks();
endtask

// Every job of a case, decodes with HARQ write-back at every other job, then its codewords decoded in loopback
task automatic test_field_codes(input string name);
  string names[$];
  fw.nbl_init();
  names = '{name};
  encode_cases(names, 1'b1);
  fw.end_checks();
endtask

// One fully punctured block column on random codewords, so every punctured vector starts with 256 ties
task automatic test_punct256();
  int c;
  int unsigned jobs[$];
  int unsigned slots[$];
  int unsigned punctured;
  int unsigned ties_before;
  fw.nbl_init();
  c = committed(PUNCT256_CASE);
  if (!case_fits(c)) return;
  check(sb.cases[c].p == 8, $sformatf("%s is a GF(256) case", PUNCT256_CASE));
  punctured = 0;
  for (int unsigned j = 0; j < sb.cases[c].jobs; j++)
    if (sb.job_word[sb.job_of(c, j)][21:16] == 1) punctured++;
  check(punctured > 0, $sformatf(
        "%0d jobs of %s puncture one block column", punctured, PUNCT256_CASE));
  fw.load_case_code(c, 1);
  case_jobs(c, frames_limit, jobs, slots, 1);
  ties_before = sb.ties_all_256_decodes;
  note($sformatf("%0d jobs of %s, three in flight", jobs.size(), PUNCT256_CASE));
  fw.run_jobs(jobs, slots, 3, 1'b1);
  check(sb.ties_all_256_decodes > ties_before, $sformatf(
        "%0d decodes matched the model from 256-way ties", sb.ties_all_256_decodes - ties_before));
  fw.end_checks();
endtask

// Forty shortened symbols on a GF(256) code, alone and with a punctured column
task automatic test_short256();
  int c;
  int unsigned jobs[$];
  int unsigned slots[$];
  int unsigned shortened;
  fw.nbl_init();
  c = committed(SHORT256_CASE);
  if (!case_fits(c)) return;
  check(sb.cases[c].p == 8, $sformatf("%s is a GF(256) case", SHORT256_CASE));
  shortened = 0;
  for (int unsigned j = 0; j < sb.cases[c].jobs; j++)
    if (sb.job_short[sb.job_of(c, j)] == SHORT256_SYMBOLS) shortened++;
  check(shortened > 0, $sformatf(
        "%0d jobs of %s shorten %0d symbols", shortened, SHORT256_CASE, SHORT256_SYMBOLS));
  fw.load_case_code(c, 3);
  case_jobs(c, frames_limit, jobs, slots, 3);
  note($sformatf("%0d jobs of %s, three in flight", jobs.size(), SHORT256_CASE));
  fw.run_jobs(jobs, slots, 3, 1'b1);
  fw.end_checks();
endtask

// A GF(256) row whose most reliable messages span fewer than 8 dimensions. Only GF(256) jobs run here, so the
// design's rank_below_p count of this run belongs to GF(256) rows.
task automatic test_rank256();
  int c;
  int unsigned jobs[$];
  int unsigned slots[$];
  fw.nbl_init();
  c = committed(RANK256_CASE);
  if (!case_fits(c)) return;
  check(sb.cases[c].p == 8, $sformatf("%s is a GF(256) case", RANK256_CASE));
  fw.load_case_code(c, 0);
  case_jobs(c, frames_limit, jobs, slots, 0);
  note($sformatf("%0d jobs of %s, two in flight", jobs.size(), RANK256_CASE));
  fw.run_jobs(jobs, slots, 2);
  fw.end_checks();
endtask

// Codes of every field back to back, so that each job changes the field of the one before it
task automatic test_mixed256();
  string names[2][4];
  int unsigned fields_seen[9];
  expect_t launched[$];
  fw.nbl_init();
  names = '{
      '{"nm24_g256_z8_r1", "nm24_g16_z8_r1", "nm24_g128_z8_r1", "nm24_g64_z8_r1"},
      '{"nm24_et1_g256_z21", "nm24_g32_z31", "nm24_g128_z21", "nm24_g16_z15"}
  };
  for (int unsigned round = 0; round < 2; round++) begin
    int c[4];
    int unsigned jobs[$];
    int unsigned slots[$];
    for (int unsigned s = 0; s < 4; s++) begin
      c[s] = committed(names[round][s]);
      if (!case_fits(c[s])) return;
      fw.load_case_code(c[s], s);
    end

    // Take the slots in turn, two jobs of each
    for (int unsigned j = 0; j < 2; j++) begin
      for (int unsigned s = 0; s < 4; s++) begin
        jobs.push_back(sb.job_of(c[s], j % sb.cases[c[s]].jobs));
        slots.push_back(s);
      end
    end
    note($sformatf(
         "round %0d: %s, %s, %s and %s in turn",
         round,
         names[round][0],
         names[round][1],
         names[round][2],
         names[round][3]
         ));
    fw.run_batches(jobs, slots, 8, launched);
    foreach (launched[i]) fields_seen[sb.cases[sb.job_case[launched[i].job]].p]++;
  end
  for (int unsigned p = 4; p <= 8; p++)
    check(fields_seen[p] > 0, $sformatf("jobs of GF(%0d) ran (%0d)", 1 << p, fields_seen[p]));
  fw.end_checks();
endtask
