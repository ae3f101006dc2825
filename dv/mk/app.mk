# APP memory and permutation unit test

TESTS += test_app
LINT_TOPS += nbl_app nbl_perm
ELAB_TOPS += nbl_app nbl_perm

APP_BUILD := $(BUILD)/app
APP_RTL := rtl/nbl_pkg.sv rtl/nbl_ram_2p.sv rtl/nbl_perm_count.sv rtl/nbl_perm_rotate.sv \
	rtl/nbl_perm_mul.sv rtl/nbl_perm.sv rtl/nbl_app.sv
APP_TB := dv/tb/app/tb_app.sv

# Builds as LANES-NM-GF_PMAX, a GF_PMAX above 6 compiled with its field envelope. 2-24-8 is the build of the
# layout of nbl_app at GF_PMAX 8 (design chapter, section Layout), which CI runs for that reason.
APP_CONFIGS := 8-16-6 8-12-5 4-8-6 4-16-5 2-12-6 2-8-5 8-24-8 2-24-8

# The GF(256) build at half the lanes runs outside CI (make test_units_long), because no shipped figure uses it
APP_LONG_CONFIGS := 4-24-8
APP_RUNS := $(APP_CONFIGS:%=test_app_%)

.PHONY: test_app $(APP_RUNS)

# Generate vectors, build and run one configuration
$(APP_RUNS): test_app_%:
	@mkdir -p $(APP_BUILD)
	@set -o pipefail; cfg=$*; set -- $$(echo $$cfg | tr - ' '); \
	rm -f $(APP_BUILD)/$$cfg.log $(APP_BUILD)/$$cfg.status; \
	echo "test_app: LANES=$$1 NM=$$2 GF_PMAX=$$3 build"; \
	envelope=; if [ $$3 -gt 6 ]; then envelope=+define+NBL_GF_PMAX=$$3; fi; \
	$(PYTHON) dv/tb/app/app_vectors.py --lanes $$1 --nm $$2 --pmax $$3 --seed 7 \
	  --out $(APP_BUILD)/$$cfg.vec \
	&& $(VERILATOR) --binary --timing --assert -j $(VERILATOR_JOBS) $(UNIT_OPT) $$envelope -Irtl $(APP_RTL) $(APP_TB) \
	  --top-module tb_app -GLANES=$$1 -GNM=$$2 -GPMAX=$$3 -Mdir $(APP_BUILD)/obj_$$cfg -o tb_app \
	  > $(APP_BUILD)/$$cfg.build.log 2>&1 \
	&& $(APP_BUILD)/obj_$$cfg/tb_app +vectors=$(APP_BUILD)/$$cfg.vec 2>&1 \
	  | sed -u "s/^/[$$cfg] /" | tee $(APP_BUILD)/$$cfg.log; \
	echo $$? > $(APP_BUILD)/$$cfg.status

# Sum the results of every configuration
test_app: $(APP_RUNS)
	@passed=0; failed=0; \
	for cfg in $(APP_CONFIGS); do \
	  line=$$(grep -E '^\[[-0-9]+\] [0-9]+ passed, [0-9]+ failed$$' $(APP_BUILD)/$$cfg.log 2>/dev/null \
	    | tail -n 1 | cut -d' ' -f2-); \
	  status=$$(cat $(APP_BUILD)/$$cfg.status 2>/dev/null || echo missing); \
	  if [ -n "$$line" ]; then \
	    set -- $$line; passed=$$((passed + $$1)); failed=$$((failed + $$3)); \
	  fi; \
	  if [ -z "$$line" ] || { [ "$$status" != 0 ] && [ "$$3" = 0 ]; }; then \
	    echo "test_app: $$cfg did not finish cleanly (status $$status), see $(APP_BUILD)/$$cfg.build.log"; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "test_app: $(words $(APP_CONFIGS)) configurations"; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
