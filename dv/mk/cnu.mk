# Check-node unit test and basis proof

TESTS += test_cnu
LINT_TOPS += nbl_cnu
ELAB_TOPS += nbl_cnu

CNU_BUILD := $(BUILD)/cnu
CNU_RTL := rtl/nbl_pkg.sv rtl/nbl_recover.sv rtl/nbl_basis.sv rtl/nbl_cnu_extract.sv \
	rtl/nbl_cnu_trellis.sv rtl/nbl_cnu.sv
CNU_TB := dv/tb/cnu/tb_cnu.sv

# Waivers: SYNCASYNCNET because assertions use the reset in disable iff
CNU_WAIVE := -Wno-SYNCASYNCNET

# Builds as NM-GF_PMAX, those above GF_PMAX 6 compiled with the package at their field envelope
CNU_CONFIGS := 16-6 12-5 8-6 24-8
CNU_RUNS := $(CNU_CONFIGS:%=test_cnu_%)

.PHONY: test_cnu formal_basis $(CNU_RUNS)

# Generate vectors, build and run one configuration
$(CNU_RUNS): test_cnu_%:
	@mkdir -p $(CNU_BUILD)
	@set -o pipefail; cfg=$*; set -- $$(echo $$cfg | tr - ' '); \
	rm -f $(CNU_BUILD)/$$cfg.log $(CNU_BUILD)/$$cfg.status; \
	echo "test_cnu: NM=$$1 GF_PMAX=$$2 vectors and build"; \
	$(PYTHON) dv/tb/cnu/cnu_vectors.py --nm $$1 --pmax $$2 --seed 11 --out $(CNU_BUILD)/vec_$$cfg \
	&& $(VERILATOR) --binary --timing --assert -Wall $(CNU_WAIVE) -j $(VERILATOR_JOBS) $(UNIT_OPT) -Irtl \
	  $$([ $$2 -gt 6 ] && echo +define+NBL_GF_PMAX=$$2) $(CNU_RTL) $(CNU_TB) \
	  --top-module tb_cnu -GNM=$$1 -GPMAX=$$2 -Mdir $(CNU_BUILD)/obj_$$cfg -o tb_cnu \
	  > $(CNU_BUILD)/$$cfg.build.log 2>&1 \
	&& $(CNU_BUILD)/obj_$$cfg/tb_cnu +vectors=$(CNU_BUILD)/vec_$$cfg +verilator+rand+reset+2 \
	  +verilator+seed+11 2>&1 | sed -u "s/^/[$$cfg] /" | tee $(CNU_BUILD)/$$cfg.log; \
	echo $$? > $(CNU_BUILD)/$$cfg.status

# Sum the results of every configuration
test_cnu: $(CNU_RUNS)
	@passed=0; failed=0; \
	for cfg in $(CNU_CONFIGS); do \
	  line=$$(grep -E '^\[[-0-9]+\] [0-9]+ passed, [0-9]+ failed$$' $(CNU_BUILD)/$$cfg.log 2>/dev/null \
	    | tail -n 1 | cut -d' ' -f2-); \
	  status=$$(cat $(CNU_BUILD)/$$cfg.status 2>/dev/null || echo missing); \
	  if [ -n "$$line" ]; then \
	    set -- $$line; passed=$$((passed + $$1)); failed=$$((failed + $$3)); \
	  fi; \
	  if [ -z "$$line" ] || { [ "$$status" != 0 ] && [ "$$3" = 0 ]; }; then \
	    echo "test_cnu: $$cfg did not finish cleanly (status $$status), see $(CNU_BUILD)/$$cfg.build.log"; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "test_cnu: $(words $(CNU_CONFIGS)) configurations"; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# Prove independence of the minimum basis at GF(8)
formal_basis:
	@mkdir -p $(CNU_BUILD)
	@echo "formal_basis: sby on formal/basis/basis.sby"
	@cd formal/basis && sby -f -d $(abspath $(CNU_BUILD))/formal_basis basis.sby \
	  > $(abspath $(CNU_BUILD))/formal_basis.log 2>&1; \
	status=$$?; tail -n 3 $(abspath $(CNU_BUILD))/formal_basis.log; \
	if [ $$status -eq 0 ] && grep -q "DONE (PASS" $(abspath $(CNU_BUILD))/formal_basis.log; then \
	  echo "1 passed, 0 failed"; \
	else \
	  echo "0 passed, 1 failed"; exit 1; \
	fi
