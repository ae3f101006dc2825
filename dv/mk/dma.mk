# DMA unit tests and proof

DMA_BUILD := $(BUILD)/dma
DMA_TB := dv/tb/dma/tb_dma_axi_mem.sv dv/tb/dma/tb_dma.sv
DMA_FV := formal/dma/nbl_dma_fv.sv dv/tb/dma/tb_dma_fv.sv
# The cover properties count only in a build with --coverage-user
DMA_VERILATE := $(VERILATOR) --binary --timing --assert --coverage-user -Irtl -f $(RTL_F) -j $(VERILATOR_JOBS) $(UNIT_OPT)

# Benches: name, top, sources, parameters, seed. The block bench has the client buffers and bursts of
# nbl_top, and checks them against nbl_pkg, and the layout bench is the reduced build of make pnr.
DMA_RUNS := block layout default small harness
DMA_TOP_block := tb_dma
DMA_SRC_block := $(DMA_TB)
DMA_PARAM_block := -GMAX_BURST=2 -GRD_BUF_BEATS=8 -GWR_BUF_BEATS=2 -GBLOCK_BUILD=1
DMA_SEED_block := 4
DMA_TOP_layout := tb_dma
DMA_SRC_layout := $(DMA_TB)
DMA_PARAM_layout := -GMAX_BURST=2 -GRD_BUF_BEATS=2 -GWR_BUF_BEATS=2
DMA_SEED_layout := 5
DMA_TOP_default := tb_dma
DMA_SRC_default := $(DMA_TB)
DMA_PARAM_default :=
DMA_SEED_default := 1
DMA_TOP_small := tb_dma
DMA_SRC_small := $(DMA_TB)
DMA_PARAM_small := -GN_WR=2 -GMAX_BURST=4 -GRD_BUF_BEATS=8 -GWR_BUF_BEATS=8 -GREQUESTS=90
DMA_SEED_small := 2
DMA_TOP_harness := tb_dma_fv
DMA_SRC_harness := $(DMA_FV)
DMA_PARAM_harness :=
DMA_SEED_harness := 3

# Cover properties that each bench prints and must hit, summed over the benches that ran
DMA_COVER_RTL := reads_at_limit read_beside_held_client read_error_beside_held_client writes_at_limit \
	write_beside_waiting_client write_error_beside_waiting_client
DMA_COVER_tb_dma := $(DMA_COVER_RTL) reset_in_burst
DMA_COVER_tb_dma_fv := $(DMA_COVER_RTL) harness_reads_at_limit harness_write_burst_end
DMA_COVER := $(sort $(foreach run,$(DMA_RUNS),$(DMA_COVER_$(DMA_TOP_$(run)))))

TESTS += test_dma
LINT_TOPS += nbl_dma
ELAB_TOPS += nbl_dma

.PHONY: test_dma formal_dma

test_dma:
	@mkdir -p $(DMA_BUILD)
	@set -e; for run in $(DMA_RUNS); do \
	  echo "test_dma: build $$run"; \
	  case $$run in \
	    block) top="$(DMA_TOP_block)"; src="$(DMA_SRC_block)"; param="$(DMA_PARAM_block)";; \
	    layout) top="$(DMA_TOP_layout)"; src="$(DMA_SRC_layout)"; param="$(DMA_PARAM_layout)";; \
	    default) top="$(DMA_TOP_default)"; src="$(DMA_SRC_default)"; param="$(DMA_PARAM_default)";; \
	    small) top="$(DMA_TOP_small)"; src="$(DMA_SRC_small)"; param="$(DMA_PARAM_small)";; \
	    harness) top="$(DMA_TOP_harness)"; src="$(DMA_SRC_harness)"; param="$(DMA_PARAM_harness)";; \
	    *) echo "test_dma: unknown bench $$run"; exit 1;; \
	  esac; \
	  $(DMA_VERILATE) $$param $$src --top-module $$top -Mdir $(DMA_BUILD)/obj_$$run -o sim \
	    > $(DMA_BUILD)/build_$$run.log 2>&1 || { cat $(DMA_BUILD)/build_$$run.log; exit 1; }; \
	done
	@passed=0; failed=0; \
	for run in $(DMA_RUNS); do \
	  case $$run in \
	    block) seed=$(DMA_SEED_block);; \
	    layout) seed=$(DMA_SEED_layout);; \
	    default) seed=$(DMA_SEED_default);; \
	    small) seed=$(DMA_SEED_small);; \
	    harness) seed=$(DMA_SEED_harness);; \
	  esac; \
	  echo "test_dma: run $$run, seed $$seed"; \
	  set -o pipefail; \
	  $(DMA_BUILD)/obj_$$run/sim +verilator+seed+$$seed +verilator+coverage+file+$(DMA_BUILD)/$$run.dat +seed=$$seed 2>&1 | tee $(DMA_BUILD)/$$run.log; \
	  status=$$?; \
	  summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(DMA_BUILD)/$$run.log | tail -n 1); \
	  if [ $$status -ne 0 ] || [ -z "$$summary" ]; then \
	    echo "test_dma: run $$run FAILED (exit $$status)"; \
	    failed=$$((failed + 1)); \
	  fi; \
	  if [ -n "$$summary" ]; then \
	    passed=$$((passed + $$(echo "$$summary" | cut -d' ' -f1))); \
	    failed=$$((failed + $$(echo "$$summary" | cut -d' ' -f3))); \
	  fi; \
	done; \
	missed=$$(cat $(DMA_RUNS:%=$(DMA_BUILD)/%.log) | awk -v expected="$(DMA_COVER)" ' \
	  /^cover: [a-z_]+ [0-9]+$$/ { hits[$$2] += $$3; seen[$$2] = 1 } \
	  END { \
	    count = split(expected, names, " "); missed = 0; \
	    for (i = 1; i <= count; i++) { \
	      name = names[i]; \
	      if (!(name in seen)) { print "test_dma: cover " name " not reported" > "/dev/stderr"; missed++ } \
	      else { print "test_dma: cover " name " " hits[name] > "/dev/stderr"; if (hits[name] == 0) missed++ } \
	    } \
	    print missed }'); \
	if [ "$$missed" != 0 ]; then echo "test_dma: $$missed cover properties never hit or not reported"; fi; \
	failed=$$((failed + $${missed:-1})); \
	echo "test_dma: $$passed passed, $$failed failed"; \
	test $$failed -eq 0

# Bounded proof of the beat accounting and reachability of its limits
DMA_FORMAL_TASKS := bmc_read bmc_write cover
DMA_FORMAL_TIMEOUT ?= 3600

formal_dma:
	@command -v sby > /dev/null || { echo "formal_dma: sby not found"; echo "formal_dma: 0 passed, 1 failed"; exit 1; }
	@mkdir -p $(DMA_BUILD)/formal
	@echo "formal_dma: sby tasks $(DMA_FORMAL_TASKS) in parallel"
	@set -o pipefail; \
	(cd formal/dma && timeout $(DMA_FORMAL_TIMEOUT) sby -f --prefix $(abspath $(DMA_BUILD))/formal/dma dma.sby \
	  $(DMA_FORMAL_TASKS)) 2>&1 | tee $(DMA_BUILD)/formal/sby.log | \
	  sed -n -u '/assertions in step\|reached cover\|DONE/p' || true
	@passed=0; failed=0; \
	for task in $(DMA_FORMAL_TASKS); do \
	  if grep -q '^PASS' $(DMA_BUILD)/formal/dma_$$task/status 2> /dev/null; then \
	    echo "formal_dma: $$task PASS"; passed=$$((passed + 1)); \
	  else \
	    echo "formal_dma: $$task FAILED or undecided"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "formal_dma: $$passed passed, $$failed failed"; \
	test $$failed -eq 0
