// Gate-level test: one decode and one encode on the smallest code

// First job of a case with the given operation
function automatic int unsigned first_job(int c, int unsigned op);
  for (int unsigned j = 0; j < sb.cases[c].jobs; j++) begin
    if (sb.job_word[sb.job_of(c, j)][0] == op[0]) return sb.job_of(c, j);
  end
  check(1'b0, $sformatf("case %s has a job of operation %0d", sb.cases[c].dir, op));
  return sb.job_of(c, 0);
endfunction

task automatic test_gate();
  int decode;
  int encode;
  string code;
  int unsigned jobs[$];
  int unsigned slots[$];
  fw.nbl_init();

  // Take the GF(256) case on a GF(256) build, which holds decodes and encodes of one code
  if (PMAX == 8) begin
    code   = "g256_z8_r1";
    decode = committed("nm24_g256_z8_r1");
    encode = decode;
  end else begin
    code   = "g16_z8_r1";
    decode = committed("core_g16_z8_r1");
    encode = committed("enc_g16_z8_r1");
  end
  if (!case_fits(decode) || !case_fits(encode)) return;
  fw.load_case_code(decode, 0);
  fw.load_case_code(encode, 1);
  jobs.push_back(first_job(decode, DECODE));
  slots.push_back(0);
  jobs.push_back(first_job(encode, ENCODE));
  slots.push_back(1);
  note($sformatf("gate: one DECODE and one ENCODE on %s", code));
  fw.run_jobs(jobs, slots, 2);
  fw.end_checks();
endtask
