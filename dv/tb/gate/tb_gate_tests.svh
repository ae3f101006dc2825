// Gate-level test: one decode and one encode on the smallest code

task automatic test_gate();
  int decode;
  int encode;
  int unsigned jobs[$];
  int unsigned slots[$];
  nbl_init();
  decode = committed("core_g16_z8_r1");
  encode = committed("enc_g16_z8_r1");
  if (!case_fits(decode) || !case_fits(encode)) return;
  load_case_code(decode, 0);
  load_case_code(encode, 1);
  jobs.push_back(sb.job_of(decode, 0));
  slots.push_back(0);
  jobs.push_back(sb.job_of(encode, 0));
  slots.push_back(1);
  note("gate: one DECODE and one ENCODE on g16_z8_r1");
  run_jobs(jobs, slots, 2);
  end_checks();
endtask
