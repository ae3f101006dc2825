# Formal proofs and the random run of the host proof harness

HOST_FV_BUILD := $(BUILD)/host_fv
HOST_FV_TASKS := order progress order2 progress2 progress2slow
# The proofs run beside the tests in CI, so they get a long time-out. On 2 cores, and on 6 cores of a machine that
# was short of memory, progress2slow had not finished after 1,500 s of wall time.
HOST_FV_TIMEOUT ?= $(if $(filter 1 2,$(NPROC)),5400,3600)
HOST_FV_JOBS ?= 3
HOST_FV_SRC := rtl/nbl_pkg.sv rtl/nbl_host_regs.sv rtl/nbl_host_fetch.sv rtl/nbl_host_jobs.sv \
	formal/host/nbl_host_fv.sv formal/host/tb_host_fv.sv
HOST_FV_SEED ?= 1
FORMAL_TARGETS ?= formal_basis formal_dma formal_host test_host_fv

# Run directories of every proof, as proof:task:directory
FORMAL_RUNS := basis:prove:$(BUILD)/cnu/formal_basis \
	dma:bmc_read:$(BUILD)/dma/formal/dma_bmc_read \
	dma:bmc_write:$(BUILD)/dma/formal/dma_bmc_write \
	dma:cover:$(BUILD)/dma/formal/dma_cover \
	host:order:$(HOST_FV_BUILD)/host_order \
	host:progress:$(HOST_FV_BUILD)/host_progress \
	host:order2:$(HOST_FV_BUILD)/host_order2 \
	host:progress2:$(HOST_FV_BUILD)/host_progress2 \
	host:progress2slow:$(HOST_FV_BUILD)/host_progress2slow

.PHONY: formal formal_host test_host_fv

# Prove job ordering in the host with one decode core (tasks order, progress) and with two (order2,
# progress2, and progress2slow with cores that may stall their done reports for 10 cycles)
formal_host:
	@command -v sby > /dev/null || { echo "formal_host: sby not found"; echo "formal_host: 0 passed, 1 failed"; exit 1; }
	@mkdir -p $(HOST_FV_BUILD)
	@echo "formal_host: sby tasks $(HOST_FV_TASKS), $(HOST_FV_JOBS) at a time, time-out $(HOST_FV_TIMEOUT) s"
	@set -o pipefail; \
	(cd formal/host && timeout $(HOST_FV_TIMEOUT) sby -f -j $(HOST_FV_JOBS) --prefix $(abspath $(HOST_FV_BUILD))/host host.sby \
	  $(HOST_FV_TASKS)) 2>&1 | tee $(HOST_FV_BUILD)/sby.log | \
	  sed -n -u '/Status\|reached cover\|DONE/p' || true
	@passed=0; failed=0; \
	for task in $(HOST_FV_TASKS); do \
	  if grep -q 'DONE (PASS' $(HOST_FV_BUILD)/host_$$task/logfile.txt 2> /dev/null; then \
	    echo "formal_host: $$task PASS"; passed=$$((passed + 1)); \
	  else \
	    echo "formal_host: $$task FAILED or undecided"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "formal_host: $$passed passed, $$failed failed"; \
	test $$failed -eq 0

# Run every property of the host harness in Verilator with random stimulus, as PIPES-JOBS-FAIR, and
# for slower cores -CORE_WAIT-RETIRE_BOUND as in task progress2slow
HOST_FV_RUNS := 1-4-1 1-4-0 2-8-1 2-8-0 2-8-1-10-47

test_host_fv:
	@mkdir -p $(HOST_FV_BUILD)
	@set -e; for run in $(HOST_FV_RUNS); do \
	  set -- $$(echo $$run | tr - ' '); \
	  echo "test_host_fv: build PIPES=$$1 JOBS=$$2 FAIR=$$3 CORE_WAIT=$${4:-2} RETIRE_BOUND=$${5:-32}"; \
	  $(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(VERILATOR_JOBS) -Irtl $(HOST_FV_SRC) \
	    --top-module tb_host_fv -GPIPES=$$1 -GJOBS=$$2 -GFAIR=$$3 -GCORE_WAIT=$${4:-2} -GRETIRE_BOUND=$${5:-32} -Mdir $(HOST_FV_BUILD)/obj_$$run -o sim \
	    > $(HOST_FV_BUILD)/build_$$run.log 2>&1 \
	    || { tail -20 $(HOST_FV_BUILD)/build_$$run.log; echo "test_host_fv: build failed"; echo "0 passed, 1 failed"; exit 1; }; \
	done
	@passed=0; failed=0; \
	for run in $(HOST_FV_RUNS); do \
	  echo "test_host_fv: run PIPES-JOBS-FAIR[-CORE_WAIT-RETIRE_BOUND] $$run, seed $(HOST_FV_SEED)"; \
	  set -o pipefail; \
	  $(HOST_FV_BUILD)/obj_$$run/sim +verilator+seed+$(HOST_FV_SEED) 2>&1 | tee $(HOST_FV_BUILD)/run_$$run.log; \
	  status=$$?; \
	  summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(HOST_FV_BUILD)/run_$$run.log | tail -n 1); \
	  if [ $$status -ne 0 ] || [ -z "$$summary" ]; then \
	    echo "test_host_fv: run $$run FAILED (exit $$status)"; failed=$$((failed + 1)); \
	  else \
	    passed=$$((passed + 1)); \
	  fi; \
	done; \
	echo "test_host_fv: $$passed passed, $$failed failed"; \
	test $$failed -eq 0

# Run every proof, then report each task from its own log
formal:
	@mkdir -p $(BUILD)
	@touch $(BUILD)/formal.stamp
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k $(FORMAL_TARGETS); \
	make_status=$$?; \
	passed=0; failed=0; \
	echo "formal: summary"; \
	printf '  %-6s %-9s %-8s %-10s %-16s %-6s %s\n' proof task result kind engine depth seconds; \
	for run in $(FORMAL_RUNS); do \
	  proof=$${run%%:*}; rest=$${run#*:}; task=$${rest%%:*}; dir=$${rest#*:}; \
	  log=$$dir/logfile.txt; config=$$dir/config.sby; \
	  result=MISSING; kind=-; engine=-; depth=-; seconds=-; \
	  if [ -f $$log ] && [ -f $$config ] && [ $$log -nt $(BUILD)/formal.stamp ]; then \
	    result=$$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' $$log | tail -n 1); \
	    [ -n "$$result" ] || result=UNFINISHED; \
	    seconds=$$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\)).*/\1/p' $$log | tail -n 1); \
	    mode=$$(awk '/^\[/ {s=$$0; next} s=="[options]" && $$1=="mode" {print $$2}' $$config | tail -n 1); \
	    depth=$$(awk '/^\[/ {s=$$0; next} s=="[options]" && $$1=="depth" {print $$2}' $$config | tail -n 1); \
	    engine=$$(awk '/^\[/ {s=$$0; next} s=="[engines]" && NF {print $$1 "-" $$2}' $$config | head -n 1); \
	    case "$$mode:$$engine" in \
	      prove:abc-pdr) kind=unbounded; depth=-;; \
	      prove:smtbmc-*) kind=unbounded; depth="k=$${depth:-20}";; \
	      bmc:*) kind=bounded;; \
	      cover:*) kind=cover;; \
	      *) kind=unknown; result=UNPARSED;; \
	    esac; \
	    if [ "$$kind" != unbounded ] && [ -z "$$depth" ]; then result=UNPARSED; fi; \
	  fi; \
	  printf '  %-6s %-9s %-8s %-10s %-16s %-6s %s\n' $$proof $$task $$result $$kind $$engine "$${depth:--}" "$${seconds:--}"; \
	  if [ "$$result" = PASS ]; then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	done; \
	if [ $$make_status -ne 0 ]; then echo "formal: a proof target or the harness run failed"; failed=$$((failed + 1)); fi; \
	echo "formal: wall time $$(( $$(date +%s) - start )) s"; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0
