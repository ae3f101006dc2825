# Equivalence of one unit with its RTL at an earlier commit, outside CI

EQY_TOP ?= nbl_ctrl
EQY_GOLD ?= c0cf784
EQY_PARAMS ?=
EQY_JOBS ?= 3
EQY_DEPTH ?= 5
EQY_TIMEOUT ?= 5400

# Give a reduced build a folder of its own, named after its values
EQY_BUILD_NAME := $(shell printf '%s' "$(EQY_PARAMS)" | sed 's/[A-Z_]*://g' | tr -c 'A-Za-z0-9' '_' | sed 's/__*/_/g; s/_$$//')
EQY_WORK := $(abspath $(BUILD))/eqy/$(EQY_TOP)$(if $(EQY_BUILD_NAME),_$(EQY_BUILD_NAME))_$(EQY_GOLD)
EQY_NOT := eqy_release: $(EQY_TOP) NOT proved equivalent to $(EQY_GOLD)

.PHONY: eqy_release

# Extract the gold RTL with its own file list, write the configuration, prove and read the partitions. The
# parameters go through the environment, because a value such as '{2,2,2} holds a quote. slang ignores a
# parameter that the top does not have, so every name is looked up in both sources first.
eqy_release:
	@command -v eqy > /dev/null || { echo "$(EQY_NOT): eqy not found"; exit 1; }
	@command -v yosys > /dev/null || { echo "$(EQY_NOT): yosys not found"; exit 1; }
	@git rev-parse -q --verify "$(EQY_GOLD)^{commit}" > /dev/null \
	  || { echo "$(EQY_NOT): no commit $(EQY_GOLD)"; exit 1; }
	@rm -rf $(EQY_WORK) && mkdir -p $(EQY_WORK)/gold
	@echo "eqy_release: $(EQY_TOP) at $(if $(EQY_PARAMS),$(EQY_PARAMS),the default build), gold $(EQY_GOLD), gate the present tree, work in $(EQY_WORK)"
	@git archive $(EQY_GOLD) rtl | tar -x -C $(EQY_WORK)/gold \
	  && test -f $(EQY_WORK)/gold/rtl/nbl.f || { echo "$(EQY_NOT): no rtl/nbl.f at $(EQY_GOLD)"; exit 1; }
	@sed 's|^|$(EQY_WORK)/gold/|' $(EQY_WORK)/gold/rtl/nbl.f > $(EQY_WORK)/gold.f
	@sed 's|^|$(CURDIR)/|' $(RTL_F) > $(EQY_WORK)/gate.f
	@params=""; set -- $$EQY_PARAMS_ENV; \
	while [ $$# -ge 2 ]; do \
	  for file in $(EQY_WORK)/gold/rtl/$(EQY_TOP).sv rtl/$(EQY_TOP).sv; do \
	    grep -Eq "parameter .*\b$$1\b" $$file || { echo "$(EQY_NOT): $$file has no parameter $$1"; exit 1; }; \
	  done; \
	  params="$$params -G $$1=$$2"; shift 2; \
	done; \
	[ $$# -eq 0 ] || { echo "$(EQY_NOT): EQY_PARAMS is not a list of names and values"; exit 1; }; \
	sed -e 's|@TOP@|$(EQY_TOP)|g' -e 's|@DEPTH@|$(EQY_DEPTH)|' -e "s|@PARAMS@|$$params|" \
	  -e 's|@GOLD_RTL@|$(EQY_WORK)/gold/rtl|' -e 's|@GOLD_F@|$(EQY_WORK)/gold.f|' \
	  -e 's|@GATE_RTL@|$(CURDIR)/rtl|' -e 's|@GATE_F@|$(EQY_WORK)/gate.f|' \
	  syn/eqy_release.eqy > $(EQY_WORK)/$(EQY_TOP).eqy
	@echo "eqy_release: eqy with $(EQY_JOBS) jobs, time-out $(EQY_TIMEOUT) s, log in $(EQY_WORK)/eqy.log"
	@free -g | awk '/^Mem:/ { print "eqy_release: " $$7 " GB of memory available" }'
	@start=$$(date +%s); \
	(cd $(EQY_WORK) && TMPDIR=/tmp timeout $(EQY_TIMEOUT) eqy -f -j $(EQY_JOBS) -d run $(EQY_TOP).eqy) 2>&1 \
	  | tee $(EQY_WORK)/eqy.log | awk '/Proved equivalence of partition/ { if (++proved % 500 == 0) \
	    print "eqy_release: " proved " partitions proved"; next } \
	  /Running strategy|run: make|finished \(returncode|Successfully proved equivalence of partition/ { next } \
	  { print; fflush() }'; \
	status=$${PIPESTATUS[0]}; echo "eqy_release: eqy ended with status $$status after $$(( $$(date +%s) - start )) s"; \
	if [ $$status -eq 124 ]; then echo "$(EQY_NOT): undecided at the time-out of $(EQY_TIMEOUT) s"; exit 1; fi
	@$(PYTHON) syn/eqy_report.py --work $(EQY_WORK)/run --top $(EQY_TOP) --gold $(EQY_GOLD)

eqy_release: export EQY_PARAMS_ENV = $(EQY_PARAMS)
