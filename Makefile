# =============================================================================
# Makefile : lint, test, elab, coverage, synth, formal, mutants
# =============================================================================

PYTHON     ?= python3
BUILD      ?= build
JOBS       ?= $(shell nproc)
# The test cases take all but two cores from six cores up and every core
# below. The mutants run two rows at a time from four cores up and one row
# below.
TEST_JOBS  ?= $(shell echo $$(( $(JOBS) >= 6 ? $(JOBS) - 2 : $(JOBS) )))
MUT_JOBS   ?= $(shell echo $$(( $(JOBS) >= 4 ? 4 : 2 )))
TOP_F      := rtl/nt_top.f
LINT_VLT   := rtl/nt_lint.vlt
PERIOD_PS  := 3011.8
ASAP7_LIB  := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SS_LIBS    := AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
              SEQ_RVT_SS_nldm_220123 SIMPLE_RVT_SS_nldm_211120

export TMPDIR := /tmp

.PHONY: ci ci-verify lint lint-slang test elab coverage coverage-report synth pnr formal \
        mutants mutants-draw cdr-acq cdr-sweep fault-campaign sweep clean

# -----------------------------------------------------------------------------
# Per-landing CI: the test command of the README
# -----------------------------------------------------------------------------
# The tests run once, on the coverage build. Lint, elab, formal and the
# mutants run beside them, and every step's wall time goes to
# $(BUILD)/ci-times.txt.
ci:
	@mkdir -p $(BUILD) && rm -f $(BUILD)/ci-times.txt
	$(MAKE) -j5 step-lint step-elab ci-verify step-formal step-mutants
	@cat $(BUILD)/ci-times.txt

ci-verify:
	$(MAKE) step-test
	$(MAKE) step-coverage-report

step-%:
	@start=$$(date +%s); $(MAKE) --no-print-directory $*; status=$$?; \
	echo "ci: $* $$(( $$(date +%s) - start )) s, exit $$status" | tee -a $(BUILD)/ci-times.txt; \
	exit $$status

# -----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on each shipped build
# -----------------------------------------------------------------------------
LINT_SIZES := 320 64

lint: $(addprefix lint-verilator-,$(LINT_SIZES)) lint-slang

lint-verilator-%:
	verilator --lint-only -Wall $(LINT_VLT) -F $(TOP_F) --top-module nt_top -GN_SYM=$*

lint-slang:
	slang -q -F $(TOP_F) --top nt_top -Wextra -Werror --error-limit=50
	slang -q -F $(TOP_F) --top nt_top -Wextra -Werror -G N_SYM=64

# -----------------------------------------------------------------------------
# Test: build each simulation once with coverage, run test cases in parallel
# -----------------------------------------------------------------------------
# The top-level modules that measure a figure run on the full-size top and
# the rest on the 64-symbol top; WHOLE_TOP=1 runs them all at full size.
WHOLE_TOP ?=

test:
	$(PYTHON) -m pytest -p no:cacheprovider -q dv/tests/model
	NT_BUILD=$(BUILD) $(PYTHON) dv/run.py --coverage -j $(TEST_JOBS) $(if $(WHOLE_TOP),--whole-top)

# -----------------------------------------------------------------------------
# Coverage: line, branch and cover points of the test run, exclusions in
# dv/cover/exclusions.tsv
# -----------------------------------------------------------------------------
coverage: test
	$(MAKE) coverage-report

coverage-report:
	NT_BUILD=$(BUILD) $(PYTHON) dv/cover/report.py

# -----------------------------------------------------------------------------
# Elab: latches, loops, undriven and multiply driven nets
# -----------------------------------------------------------------------------
elab:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/elab.log -c syn/elab.tcl

# -----------------------------------------------------------------------------
# Synth: every unit at full size, the top level's own logic, and the table
#   make synth
#   make synth UNIT=nt_mlse PARAMS="-G N_SYM=16"
#   make synth UNIT=nt_mlse SPLIT=split
# -----------------------------------------------------------------------------
# A unit marked split is synthesized one module at a time, because in one run
# it needs more memory than a shared 24 GB machine leaves. Its modules are
# timed together.
SYN_UNITS := nt_regs nt_seq nt_adapt nt_tx nt_rxfe nt_dec nt_cdr nt_mon nt_lbdfe:split \
             nt_mlse:split nt_ffe
UNIT      ?=
PARAMS    ?=
BOXES     ?=
SPLIT     ?=
THROUGH   ?=
CONE      ?=
SPACE     := $(subst ,, )
SYN_OUT    = $(BUILD)/syn/$(UNIT)$(subst $(SPACE),,$(subst =,,$(subst -G ,_,$(PARAMS))))$(if $(BOXES),_own)$(if $(SPLIT),_$(SPLIT))$(if $(CONE),_cone)
FRAIG_CONFLICTS ?=
SYN_ENV    = NT_TOP=$(UNIT) NT_FILELIST=rtl/$(UNIT).f NT_PARAMS="$(PARAMS)" \
             NT_PERIOD_PS=$(PERIOD_PS) NT_LIBERTY="$(SYN_LIBS)" NT_BLACKBOX="$(BOXES)" NT_CONE="$(CONE)" \
             NT_FRAIG_CONFLICTS="$(FRAIG_CONFLICTS)"
SYN_TIME   = /usr/bin/time -f "%M kB peak, %e s" -o
SYN_LIBS   = $(foreach l,$(SS_LIBS),$(abspath $(BUILD))/lib/$(l).lib)

$(BUILD)/lib/.done:
	@mkdir -p $(BUILD)/lib
	@for lib in $(SS_LIBS); do \
	  src=$$(ls $(ASAP7_LIB)/asap7sc7p5t_$$lib.lib* | head -1); \
	  case $$src in *.gz) zcat $$src > $(BUILD)/lib/$$lib.lib ;; *) cp $$src $(BUILD)/lib/$$lib.lib ;; esac; \
	done
	@touch $@

SYN_NAMES  = $(foreach u,$(SYN_UNITS),$(firstword $(subst :, ,$(u))))
SYN_RUNS   = $(addprefix $(BUILD)/syn/,$(subst :,_,$(SYN_UNITS)))
SYN_LINKED = $(BUILD)/syn/nt_top_linked

# The full-size top level: its own logic linked with the netlist of every
# unit, timed as one design
.PHONY: synth-link
synth-link: $(BUILD)/lib/.done
	@mkdir -p $(SYN_LINKED)
	@echo $(BUILD)/syn/nt_top_own $(SYN_RUNS) | tr ' ' '\n' > $(SYN_LINKED)/runs.txt
	NT_TOP=nt_top NT_OUT=$(SYN_LINKED) NT_PERIOD_PS=$(PERIOD_PS) NT_LIBERTY="$(SYN_LIBS)" \
	NT_NETLISTS="$$(for run in $$(cat $(SYN_LINKED)/runs.txt); do \
	  if [ -f $$run/parts.txt ]; then sed "s|.*|$$run/&/netlist.v|" $$run/parts.txt; \
	  else echo $$run/netlist.v; fi; done)" \
	NT_THROUGH="u_mon/o_lol u_*/o_*" \
	  $(SYN_TIME) $(SYN_LINKED)/sta_usage.txt sta -no_init -exit syn/sta.tcl > $(SYN_LINKED)/sta.log
	@echo "nt_top" > $(SYN_LINKED)/config.txt
	$(PYTHON) syn/table.py $(SYN_LINKED)

# The lane reset at full size, from restart_r in nt_regs through the top
# level's own logic to the flops of every unit, timed as one design. The units
# in RESET_CONES are too large to synthesize whole at full size here and are
# linked as the cone of their reset input (make synth UNIT=<unit> CONE=i_rst_n).
RESET_CONES := nt_rxfe nt_ffe nt_lbdfe nt_mlse
RESET_UNITS := nt_seq nt_adapt nt_tx nt_dec nt_cdr nt_mon
RESET_PINS  := u_seq u_adapt u_tx u_rxfe u_ffe u_lbdfe u_mlse u_dec u_cdr u_mon
SYN_RESET    = $(BUILD)/syn/nt_top_reset

.PHONY: synth-reset
synth-reset: $(BUILD)/lib/.done
	@mkdir -p $(SYN_RESET)
	NT_TOP=nt_top NT_OUT=$(SYN_RESET) NT_PERIOD_PS=$(PERIOD_PS) NT_LIBERTY="$(SYN_LIBS)" \
	NT_NETLISTS="$(foreach run,nt_top_own nt_regs $(RESET_UNITS) $(addsuffix _cone,$(RESET_CONES)),$(BUILD)/syn/$(run)/netlist.v)" \
	NT_THROUGH="u_regs/o_restart $(foreach unit,$(RESET_PINS),u_regs/o_restart,$(unit)/i_*rst_n,$(unit)/*/D)" \
	  $(SYN_TIME) $(SYN_RESET)/sta_usage.txt sta -no_init -exit syn/sta.tcl > $(SYN_RESET)/sta.log
	@grep -H "^Startpoint\|slack" $(SYN_RESET)/through.txt

ifeq ($(UNIT),)
# One unit at a time, because the largest take about half the memory
synth:
	@for entry in $(SYN_UNITS); do \
	  split=$$(echo $$entry | sed -n 's/.*://p'); \
	  $(MAKE) --no-print-directory synth UNIT=$${entry%%:*} SPLIT=$$split || exit 1; \
	done
	$(MAKE) --no-print-directory synth UNIT=nt_top BOXES="$(SYN_NAMES)"
	$(MAKE) --no-print-directory synth-link
	$(MAKE) --no-print-directory synth UNIT=nt_top PARAMS="-G N_SYM=64"
	$(PYTHON) syn/table.py $(SYN_RUNS) $(BUILD)/syn/nt_top_own $(SYN_LINKED) \
	  $(BUILD)/syn/nt_top_N_SYM64
else ifeq ($(SPLIT),)
synth: $(BUILD)/lib/.done
	@mkdir -p $(SYN_OUT)
	$(SYN_ENV) NT_OUT=$(SYN_OUT) $(SYN_TIME) $(SYN_OUT)/usage.txt \
	  yosys -q -l $(SYN_OUT)/yosys.log -c syn/synth.tcl
	NT_TOP=$(UNIT) NT_OUT=$(SYN_OUT) NT_PERIOD_PS=$(PERIOD_PS) NT_LIBERTY="$(SYN_LIBS)" NT_THROUGH="$(THROUGH)" \
	  $(SYN_TIME) $(SYN_OUT)/sta_usage.txt sta -no_init -exit syn/sta.tcl > $(SYN_OUT)/sta.log
	@echo "$(UNIT) $(PARAMS)" > $(SYN_OUT)/config.txt
	$(PYTHON) syn/table.py $(SYN_OUT)
else
# One run per module of the unit, timed together
synth: $(BUILD)/lib/.done
	@rm -rf $(SYN_OUT) && mkdir -p $(SYN_OUT)
	$(SYN_ENV) NT_OUT=$(SYN_OUT) NT_PART=list yosys -q -l $(SYN_OUT)/parts.log -c syn/synth.tcl
	@for part in $$(cat $(SYN_OUT)/parts.txt); do \
	  mkdir -p $(SYN_OUT)/$$part; \
	  echo "synth: $(UNIT) part $$part"; \
	  $(SYN_ENV) NT_OUT=$(SYN_OUT)/$$part NT_PART=$$part $(SYN_TIME) $(SYN_OUT)/$$part/usage.txt \
	    yosys -q -l $(SYN_OUT)/$$part/yosys.log -c syn/synth.tcl || exit 1; \
	done
	NT_TOP=$(UNIT) NT_OUT=$(SYN_OUT) NT_PERIOD_PS=$(PERIOD_PS) NT_LIBERTY="$(SYN_LIBS)" NT_THROUGH="$(THROUGH)" \
	NT_NETLISTS="$$(sed 's|.*|$(SYN_OUT)/&/netlist.v|' $(SYN_OUT)/parts.txt)" \
	  $(SYN_TIME) $(SYN_OUT)/sta_usage.txt sta -no_init -exit syn/sta.tcl > $(SYN_OUT)/sta.log
	@echo "$(UNIT) $(PARAMS)" > $(SYN_OUT)/config.txt
	$(PYTHON) syn/table.py $(SYN_OUT)
endif

# -----------------------------------------------------------------------------
# Netlist checks: the top level at a reduced word, synthesized and simulated
# in Icarus with the ASAP7 cell models, outside per-landing CI
# -----------------------------------------------------------------------------
# The top level is synthesized one module at a time and the module netlists
# are joined into one file, because the flat run at 64 symbols needs more
# than 8 GB. The SAT sweep of ABC is bounded to 10,000 conflicts per node,
# which takes the signal detector from about 11 minutes to seconds.
NETLIST_SYM := 64
NETLIST_FRAIG := 10000
NETLIST_DIR  = $(BUILD)/syn/nt_top_N_SYM$(NETLIST_SYM)_split
NETLIST_RUN  = $(PYTHON) syn/netlist.py $(NETLIST_DIR)/netlist.v --n-sym $(NETLIST_SYM) \
               --build $(BUILD)/netlist

.PHONY: netlist netlist-test netlist-x

netlist: $(NETLIST_DIR)/netlist.v

$(NETLIST_DIR)/netlist.v: $(wildcard rtl/*.sv rtl/*.f)
	$(MAKE) --no-print-directory synth UNIT=nt_top PARAMS="-G N_SYM=$(NETLIST_SYM)" SPLIT=split \
	  FRAIG_CONFLICTS=$(NETLIST_FRAIG)
	sed 's|.*|$(NETLIST_DIR)/&/netlist.v|' $(NETLIST_DIR)/parts.txt | xargs cat > $@.tmp
	mv $@.tmp $@

netlist-test: netlist
	$(NETLIST_RUN) --module test_random_ffe --test test_random_ffe_small_signals

netlist-x: netlist
	$(NETLIST_RUN) --module test_netlist_x

# -----------------------------------------------------------------------------
# Pnr: OpenROAD flow on every unit from one config and SDC, outside CI
#   make pnr
#   make pnr UNIT=nt_lbdfe PNR_SIZE=32
#   make pnr UNIT=nt_rxfe PNR_SIZE=20 PNR_PARAMS="N_SLICE 2"
#   make pnr-report UNIT=nt_lbdfe PNR_SIZE=32
# -----------------------------------------------------------------------------
# Units past about 40,000 cells at full size are laid out in a reduced form,
# unit:N_SYM followed by any further top parameters as :NAME=value
PNR_UNITS := nt_regs nt_seq nt_adapt:32 nt_rxfe:20:N_SLICE=2 nt_dec nt_cdr nt_mon:32 nt_tx:32 \
             nt_lbdfe:12:SEG=6 nt_mlse:4:BLK=2 nt_ffe:4:PHASE_GROUP=4
PNR_SIZE  ?=
# Further top parameters of a reduced form, for example BLK 4 of nt_mlse
PNR_PARAMS ?=
PNR_TAG    = $(if $(PNR_SIZE),_$(PNR_SIZE))

.PHONY: pnr-report

# Every entry of PNR_UNITS in turn, a failed one not stopping the rest
define pnr_each
	@status=0; for entry in $(PNR_UNITS); do \
	  unit=$$(echo $$entry | cut -d: -f1); \
	  size=$$(echo $$entry | cut -s -d: -f2); \
	  params=$$(echo $$entry | cut -s -d: -f3- | tr ':=' '  '); \
	  $(MAKE) --no-print-directory $(1) UNIT=$$unit PNR_SIZE=$$size PNR_PARAMS="$$params" || status=1; \
	done; exit $$status
endef

ifeq ($(UNIT),)
pnr:
	$(call pnr_each,pnr)

pnr-report:
	$(call pnr_each,pnr-report)
else
pnr:
	@mkdir -p $(BUILD)/pnr
	cd $(BUILD)/pnr && make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/pnr/config.mk) \
	  NT_ROOT=$(abspath .) NT_UNIT=$(UNIT) NT_PARAMS="$(if $(PNR_SIZE),N_SYM $(PNR_SIZE)) $(PNR_PARAMS)" \
	  NT_TAG=$(PNR_TAG) NUM_CORES=$(JOBS) WORK_HOME=$(abspath $(BUILD))/pnr
	$(MAKE) --no-print-directory pnr-report

pnr-report:
	$(PYTHON) syn/pnr/report.py $(abspath $(BUILD))/pnr $(UNIT)$(PNR_TAG)
endif

# -----------------------------------------------------------------------------
# Eqy: a unit at an older commit against the working tree, at the size and
# parameters of a layout form (outside CI)
#   make eqy UNIT=nt_cdr REV=7db54ca
#   make eqy UNIT=nt_mlse REV=6e55dde PNR_SIZE=4 PNR_PARAMS="BLK 2"
# -----------------------------------------------------------------------------
REV        ?=
EQY_JOBS   ?= 2
EQY_OUT     = $(BUILD)/eqy/$(UNIT)$(PNR_TAG)_$(REV)
EQY_PARAMS  = $(shell echo "$(if $(PNR_SIZE),N_SYM $(PNR_SIZE)) $(PNR_PARAMS)" | \
                sed 's/\([^ ][^ ]*\) \([^ ][^ ]*\)/-G \1=\2/g')

.PHONY: eqy

eqy:
	@test -n "$(UNIT)" -a -n "$(REV)" || { echo "eqy: UNIT and REV must be given"; exit 1; }
	@rm -rf $(EQY_OUT) && mkdir -p $(EQY_OUT)/gold
	git archive $(REV) rtl | tar -x -C $(EQY_OUT)/gold
	sed -e 's|@GOLD@|$(abspath $(EQY_OUT))/gold/rtl|' -e 's|@GATE@|$(abspath rtl)|' \
	  -e 's|@UNIT@|$(UNIT)|g' -e 's|@PARAMS@|$(EQY_PARAMS)|' syn/eqy.eqy > $(EQY_OUT)/$(UNIT).eqy
	$(SYN_TIME) $(EQY_OUT)/usage.txt eqy -f -j $(EQY_JOBS) -d $(EQY_OUT)/run $(EQY_OUT)/$(UNIT).eqy

# -----------------------------------------------------------------------------
# Formal: SymbiYosys proofs
# -----------------------------------------------------------------------------
SBY_FILES := $(wildcard dv/formal/*/*.sby)

formal:
	@mkdir -p $(BUILD)/formal
	@test -n "$(SBY_FILES)" || { echo "formal: no proofs found"; exit 1; }
	@for sby in $(SBY_FILES); do \
	  name=$$(basename $$sby .sby); \
	  echo "formal: $$sby"; \
	  sby -f -d $(BUILD)/formal/$$name $$sby > $(BUILD)/formal/$$name.log 2>&1; \
	  tail -1 $(BUILD)/formal/$$name.log; \
	  grep -q "DONE (PASS" $(BUILD)/formal/$$name.log || exit 1; \
	done

# -----------------------------------------------------------------------------
# Mutants: one-line RTL faults from dv/mutants/table.tsv
# -----------------------------------------------------------------------------
mutants:
	NT_BUILD=$(BUILD) $(PYTHON) dv/mutants/run.py -j $(MUT_JOBS)

# A feature draw adds COUNT rows per unit on the lines changed since CHANGED
mutants-draw:
	$(PYTHON) dv/mutants/draw.py $(if $(CHANGED),--changed $(CHANGED) $(COUNT)) $(UNITS)

# Timing loop acquisition on the channel models (outside CI)
cdr-acq:
	$(PYTHON) dv/model/nt_cdr_acq.py --jobs $(JOBS)
	$(PYTHON) dv/model/nt_cdr_acq.py --jobs $(JOBS) --fd-step 0
	$(PYTHON) dv/model/nt_cdr_acq.py --jobs $(JOBS) --profile normal --cycles 16384

# Offset sweep of the closed timing loop (outside CI)
cdr-sweep:
	NT_BUILD=$(BUILD) $(PYTHON) dv/run.py cdrsweep -j $(JOBS)
	@for sign in plus minus; do \
	  $(PYTHON) -c "import json, sys; print('cdr-sweep: largest offset held, ' + sys.argv[2] + ': %+d ppm' % json.load(open(sys.argv[1]))['largest_offset_ppm'])" \
	    $(BUILD)/sim/top/run/test_cdr_sweep_$$sign/all/cdr_sweep_$$sign.json $$sign || exit 1; \
	done

# Twenty fault injections, four runs side by side (also in CI)
fault-campaign:
	NT_BUILD=$(BUILD) $(PYTHON) dv/run.py top -k test_fault_campaign_ -j $(JOBS)

# -----------------------------------------------------------------------------
# Metric sweep of the sequence detector (outside CI)
# -----------------------------------------------------------------------------
sweep:
	$(PYTHON) dv/model/nt_sweep.py

clean:
	rm -rf $(BUILD)
