# Guadalupe-FH build targets

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
BUILD ?= build
export TMPDIR := /tmp

BUILDS := u t
TOP_u := gfh_top_u
LIST_u := rtl/gfh_u.f
TOP_t := gfh_top_t
LIST_t := rtl/gfh_t.f

.PHONY: all lint test elab coverage model mutants formal synth synth_one synth_piece pnr gate gate_unit gate_top clean

all: lint test elab

# Lint every shipped build with Verilator and slang
lint:
	@for b in $(BUILDS); do \
	  top=$$(case $$b in u) echo $(TOP_u);; t) echo $(TOP_t);; esac); \
	  list=$$(case $$b in u) echo $(LIST_u);; t) echo $(LIST_t);; esac); \
	  echo "lint: verilator -Wall, build $$b ($$top)"; \
	  verilator --lint-only -Wall -Irtl rtl/lint.vlt -f $$list --top-module $$top; \
	  echo "lint: slang, build $$b ($$top)"; \
	  slang -q -I rtl -f $$list --top $$top; \
	done
	@echo "lint: clean"

# Unit and top-level tests on fixed seeds
test:
	@BUILD=$(BUILD) dv/run_tests.sh

# Line, branch and cover point coverage of the RTL. Every make test run records it, so the
# target reads the runs of the last make test, and runs the tests first only when a source
# file has changed since or no run has finished.
coverage:
	@runs=$(BUILD)/test/coverage/runs.txt; \
	if [ ! -e $$runs ] || [ -n "$$(find rtl dv -newer $$runs -print -quit)" ]; then \
	  echo "coverage: no make test run of the current sources, running the tests"; \
	  BUILD=$(BUILD) dv/run_tests.sh || true; \
	else \
	  echo "coverage: reading the runs of the last make test"; \
	fi; \
	python3 dv/coverage/report.py $(BUILD)/test/coverage

# Read the whole design in Yosys and refuse latches, loops and bad drivers
elab:
	@mkdir -p $(BUILD)/elab
	@for b in $(BUILDS); do \
	  top=$$(case $$b in u) echo $(TOP_u);; t) echo $(TOP_t);; esac); \
	  list=$$(case $$b in u) echo $(LIST_u);; t) echo $(LIST_t);; esac); \
	  echo "elab: yosys, build $$b ($$top)"; \
	  yosys -q -l $(BUILD)/elab/$$b.log -p "read_slang -D SYNTHESIS -I rtl -f $$list --top $$top; \
	    hierarchy -check -top $$top; proc; flatten; opt_clean; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	    check -assert"; \
	done
	@echo "elab: clean"

# Murphi models, outside CI; the pipeline model idles legally at the end of its feed, so it
# runs without deadlock detection and relies on its liveness properties
model:
	@mkdir -p $(BUILD)/model
	@for m in gfh_protocol gfh_seq_pipe; do \
	  flags=$$([ $$m = gfh_seq_pipe ] && echo "--deadlock-detection off"); \
	  echo "model: $$m"; \
	  rumur --set-capacity 1000000000 $$flags dv/murphi/$$m.m --output $(BUILD)/model/$$m.c; \
	  cc -O2 -mcx16 -o $(BUILD)/model/$$m $(BUILD)/model/$$m.c -lpthread; \
	  $(BUILD)/model/$$m; \
	done

# Planted faults, each on a copy of the tree against the test named in its row
mutants:
	@BUILD=$(BUILD) dv/mutants/run.sh

# SymbiYosys proofs of the properties at the formal sizes, one line per property
formal:
	@BUILD=$(BUILD) dv/formal/run.sh

# Synthesis and timing with the OpenROAD flow, outside CI
# Plain make synth takes both builds whole, side by side. DESIGN_NAME picks one
# top or one unit of syn/units.mk, whose files UNIT_FILES can replace. Each run
# fails past SYNTH_LIMIT seconds, the budget of a whole block, and on a negative
# setup slack after sizing, outside the reset synchronizers. A whole block also has
# its reset release timed after gain buffering, which must not be negative either.
# Yosys and ABC run single-threaded, so a whole block is mapped in pieces, SYNTH_JOBS
# processes at a time: each unit of its SYNTH_PARTS list alone, and the rest (the
# glue) with those units as black boxes. The netlists are then joined and timed as
# one block. Plain make synth therefore keeps up to twice SYNTH_JOBS cores busy.
# The setup and reset timing of a block run side by side, each in about 5 GB, and
# SYNTH_TIMING_JOBS=1 runs them one after the other where memory is short. Their
# steps are shown as they finish, with the seconds since each run started.
include syn/units.mk

SYNTH_DESIGNS := $(or $(DESIGN_NAME),$(TOP_u) $(TOP_t))
SYNTH_CORES ?= 1
SYNTH_JOBS ?= 4
SYNTH_TIMING_JOBS ?= 2
SYNTH_LIMIT ?= 1800
SYNTH_WORK = $(abspath $(BUILD))/synth
SYNTH_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYNTH_WORK) NUM_CORES=$(SYNTH_CORES)

# Show the progress lines of each run as they come and its summary at the end
synth:
	@test -d "$(FLOW_HOME)" || { echo "synth: FLOW_HOME does not name the flow"; exit 1; }
	@mkdir -p $(SYNTH_WORK)
	@for design in $(SYNTH_DESIGNS); do \
	  $(MAKE) --no-print-directory synth_one SYNTH_ONE=$$design 2>&1 \
	    | tee $(SYNTH_WORK)/$$design.out | sed -u -n -e "/^synth: $$design /p" & \
	done; \
	failed=0; \
	for design in $(SYNTH_DESIGNS); do \
	  wait -n || failed=1; \
	done; \
	for design in $(SYNTH_DESIGNS); do \
	  grep -v "^synth: $$design " $(SYNTH_WORK)/$$design.out || true; \
	  tail -n 1 $(SYNTH_WORK)/$$design.out | grep -qx "synth: $$design passed" || failed=1; \
	done; \
	[ $$failed = 0 ] || { echo "synth: FAILED"; exit 1; }; \
	echo "synth: $(SYNTH_DESIGNS) passed"

# One synthesis run, started by the synth target
SYNTH_ONE_FILES = $(or $(UNIT_FILES),$(UNIT_FILES_$(SYNTH_ONE)))
SYNTH_ONE_PARTS = $(if $(SYNTH_ONE_FILES),,$(SYNTH_PARTS_$(SYNTH_ONE)))
SYNTH_ONE_FLOW = $(SYNTH_FLOW) DESIGN_NAME=$(SYNTH_ONE) UNIT_FILES="$(SYNTH_ONE_FILES)"
SYNTH_ONE_REPORTS = $(SYNTH_WORK)/reports/asap7/$(SYNTH_ONE)/base
SYNTH_ONE_RESULTS = $(SYNTH_WORK)/results/asap7/$(SYNTH_ONE)/base
SYNTH_ONE_LOG = $(SYNTH_WORK)/$(SYNTH_ONE)
SYNTH_PROGRESS = sed -u -n -e 's/^\(sta\|reset\): \(.* after [0-9]* s\)$$/synth: $(SYNTH_ONE) \1: \2/p'

# Pieces of a whole block
# A part runs in the flow variant named after its block, and the glue in the
# variant glue of the block itself.
synth_variant = $(if $(filter $(1),$(SYNTH_ONE)),glue,$(SYNTH_ONE))
synth_results = $(SYNTH_WORK)/results/asap7/$(1)/$(call synth_variant,$(1))
synth_reports = $(SYNTH_WORK)/reports/asap7/$(1)/$(call synth_variant,$(1))
SYNTH_PIECES = $(SYNTH_ONE) $(SYNTH_ONE_PARTS)
SYNTH_NETLISTS = $(foreach piece,$(SYNTH_PIECES),$(call synth_results,$(piece))/1_2_yosys.v)
SYNTH_STATS = $(foreach piece,$(SYNTH_PIECES),$(call synth_reports,$(piece))/synth_stat.txt)
SYNTH_MAPS = $(foreach piece,$(SYNTH_PIECES),\
  $(piece) $(call synth_results,$(piece))/1_1_yosys_canonicalize.rtlil)
SYNTH_JOIN_FLOW = $(SYNTH_ONE_FLOW) $(if $(SYNTH_ONE_PARTS),\
  SYNTH_NETLIST_FILES="$(SYNTH_NETLISTS)" SYNTH_MODULE_MAPS="$(SYNTH_MAPS)")

synth_one:
	@case " $(TOP_u) $(TOP_t) $(PNR_UNITS) gfh_rply_release " in *" $(SYNTH_ONE) "*) ;; \
	  *) test -n "$(UNIT_FILES)" || { echo "synth: $(SYNTH_ONE) is no top or unit of syn/units.mk"; exit 1; };; esac
	@echo "synth: $(SYNTH_ONE) on $(SYNTH_CORES) cores, limit $(SYNTH_LIMIT) s, log $(SYNTH_ONE_LOG)_synth.log"
	@start=$$(date +%s); \
	if [ -n "$(SYNTH_ONE_PARTS)" ]; then \
	  echo "synth: $(SYNTH_ONE) in $(words $(SYNTH_PIECES)) pieces, $(SYNTH_JOBS) at a time: glue $(SYNTH_ONE_PARTS)"; \
	  printf '%s\n' $(SYNTH_PIECES) | xargs -P $(SYNTH_JOBS) -I{} $(MAKE) --no-print-directory \
	    synth_piece SYNTH_ONE=$(SYNTH_ONE) SYNTH_PIECE={} SYNTH_DEADLINE=$$(( start + $(SYNTH_LIMIT) )) \
	    || { echo "synth: $(SYNTH_ONE) a piece failed or ran past $(SYNTH_LIMIT) s"; exit 1; }; \
	  echo "synth: $(SYNTH_ONE) pieces mapped after $$(( $$(date +%s) - start )) s, joining them"; \
	fi; \
	left=$$(( $(SYNTH_LIMIT) - ($$(date +%s) - start) )); \
	if ! timeout $$(( left > 0 ? left : 1 )) $(SYNTH_JOIN_FLOW) synth > $(SYNTH_ONE_LOG)_synth.log 2>&1; then \
	  tail -n 20 $(SYNTH_ONE_LOG)_synth.log; \
	  echo "synth: $(SYNTH_ONE) flow failed or ran past $(SYNTH_LIMIT) s"; exit 1; \
	fi; \
	if [ -n "$(SYNTH_ONE_PARTS)" ]; then \
	  awk -v parts="$(SYNTH_ONE_PARTS)" '$$1 == "module" { name = $$2; sub(/\(.*/, "", name); count[name]++ } \
	    END { for (name in count) if (count[name] > 1) { print "module " name " defined twice"; bad = 1 } \
	      n = split(parts, list, " "); \
	      for (i = 1; i <= n; i++) if (!(list[i] in count)) { print "part " list[i] " missing"; bad = 1 } \
	      exit bad }' $(SYNTH_ONE_RESULTS)/1_2_yosys.v | sed -e 's/^/synth: $(SYNTH_ONE) joined netlist: /' \
	    || { echo "synth: $(SYNTH_ONE) joined netlist does not link"; exit 1; }; \
	fi; \
	echo "synth: $(SYNTH_ONE) netlist written after $$(( $$(date +%s) - start )) s, timing it"; \
	rm -f $(SYNTH_ONE_REPORTS)/sta_summary.txt $(SYNTH_ONE_REPORTS)/reset_summary.txt; \
	left=$$(( $(SYNTH_LIMIT) - ($$(date +%s) - start) )); \
	( timeout $$(( left > 0 ? left : 1 )) $(SYNTH_JOIN_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/sta.tcl \
	  RUN_LOG_NAME_STEM=sta_synth 2>&1 | tee $(SYNTH_ONE_LOG)_sta.log | $(SYNTH_PROGRESS) ) & sta=$$!; \
	sta_failed=0; side=$$([ $(SYNTH_TIMING_JOBS) -gt 1 ] && echo 1 || echo 0); \
	[ $$side = 1 ] || wait $$sta || sta_failed=1; \
	left=$$(( $(SYNTH_LIMIT) - ($$(date +%s) - start) )); \
	if [ -z "$(SYNTH_ONE_FILES)" ]; then \
	  ( timeout $$(( left > 0 ? left : 1 )) $(SYNTH_JOIN_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/reset.tcl \
	    RUN_LOG_NAME_STEM=reset_synth 2>&1 | tee $(SYNTH_ONE_LOG)_reset.log | $(SYNTH_PROGRESS) ) & reset=$$!; \
	fi; \
	[ $$side = 0 ] || wait $$sta || sta_failed=1; \
	reset_failed=0; [ -z "$(SYNTH_ONE_FILES)" ] && { wait $$reset || reset_failed=1; }; \
	if [ $$sta_failed = 1 ]; then \
	  tail -n 20 $(SYNTH_ONE_LOG)_sta.log; \
	  echo "synth: $(SYNTH_ONE) timing failed or ran past $(SYNTH_LIMIT) s"; exit 1; \
	fi; \
	echo "synth: $(SYNTH_ONE) timed after $$(( $$(date +%s) - start )) s"; \
	awk -f syn/summary.awk $(SYNTH_ONE_REPORTS)/sta_summary.txt; \
	echo "synth: full timing report in $(SYNTH_ONE_REPORTS)/sta_synth.txt"; \
	if [ -n "$(SYNTH_ONE_PARTS)" ]; then \
	  for stat in $(SYNTH_STATS); do \
	    awk '/^ +[0-9]+ +[^ ]+ cells$$/ { cells = $$1 } END { print cells + 0 }' $$stat; \
	  done | awk -v parts=$(words $(SYNTH_ONE_PARTS)) \
	    -v joined=$$(awk '/^cells / { print $$2 }' $(SYNTH_ONE_REPORTS)/sta_summary.txt) \
	    '{ sum += $$1 } END { \
	      printf "synth: $(SYNTH_ONE) %d cells joined, %d in the pieces less %d black-box instances\n", \
	        joined, sum, parts; \
	      exit joined != sum - parts }' \
	    || { echo "synth: $(SYNTH_ONE) joined netlist lost or gained cells"; exit 1; }; \
	fi; \
	if [ -z "$(SYNTH_ONE_FILES)" ]; then \
	  if [ $$reset_failed = 1 ]; then \
	    tail -n 20 $(SYNTH_ONE_LOG)_reset.log; \
	    echo "synth: $(SYNTH_ONE) reset timing failed or ran past $(SYNTH_LIMIT) s"; exit 1; \
	  fi; \
	  sed -e 's/^/synth: /' $(SYNTH_ONE_REPORTS)/reset_summary.txt; \
	  grep -qE '^release WC [0-9.]+ ps$$' $(SYNTH_ONE_REPORTS)/reset_summary.txt \
	    || { echo "synth: $(SYNTH_ONE) reset release misses or is unreadable"; exit 1; }; \
	fi; \
	awk '/^logic 1 -?[0-9.]+ ps / { slack = $$3 } END { exit !(slack ~ /^[0-9.]+$$/) }' \
	  $(SYNTH_ONE_REPORTS)/sta_summary.txt \
	  || { echo "synth: $(SYNTH_ONE) misses setup after sizing"; exit 1; }; \
	echo "synth: $(SYNTH_ONE) done in $$(( $$(date +%s) - start )) s"; \
	echo "synth: $(SYNTH_ONE) passed"

# One piece of a whole block, started by synth_one
# Every piece takes the other parts as black boxes, and the glue takes them all.
# A part may hold other parts, as gfh_seq holds gfh_seq_table and gfh_seq_compare.
SYNTH_PIECE_NAME = $(if $(filter $(SYNTH_PIECE),$(SYNTH_ONE)),glue,part $(SYNTH_PIECE))
SYNTH_PIECE_RESULTS = $(call synth_results,$(SYNTH_PIECE))
SYNTH_PIECE_BOXES = $(sort $(filter-out $(SYNTH_PIECE),$(SYNTH_ONE_PARTS)))
SYNTH_PIECE_FLOW = $(SYNTH_FLOW) DESIGN_NAME=$(SYNTH_PIECE) FLOW_VARIANT=$(call synth_variant,$(SYNTH_PIECE)) \
  SYNTH_BLACKBOXES="$(SYNTH_PIECE_BOXES)" SYNTH_CANONICALIZE_TCL=$(CURDIR)/syn/keep_parts.tcl \
  $(if $(filter $(SYNTH_PIECE),$(SYNTH_ONE)),,UNIT_FILES="$(UNIT_FILES_$(SYNTH_PIECE))")
SYNTH_PIECE_LOG = $(SYNTH_WORK)/$(SYNTH_ONE)_$(subst part ,,$(SYNTH_PIECE_NAME)).log

# Elaborate a piece again when its black boxes change, since the flow does not
# see them as a dependency
synth_piece:
	@echo "synth: $(SYNTH_ONE) $(SYNTH_PIECE_NAME) started"
	@mkdir -p $(SYNTH_PIECE_RESULTS)
	@[ "$$(cat $(SYNTH_PIECE_RESULTS)/black_boxes.txt 2>/dev/null)" = "$(SYNTH_PIECE_BOXES)" ] || { \
	  rm -f $(SYNTH_PIECE_RESULTS)/1_1_yosys_canonicalize.rtlil; \
	  echo "$(SYNTH_PIECE_BOXES)" > $(SYNTH_PIECE_RESULTS)/black_boxes.txt; }
	@start=$$(date +%s); left=$$(( $(SYNTH_DEADLINE) - start )); \
	if ! timeout $$(( left > 0 ? left : 1 )) $(SYNTH_PIECE_FLOW) \
	    $(SYNTH_PIECE_RESULTS)/1_2_yosys.v > $(SYNTH_PIECE_LOG) 2>&1; then \
	  tail -n 20 $(SYNTH_PIECE_LOG); \
	  echo "synth: $(SYNTH_ONE) $(SYNTH_PIECE_NAME) failed after $$(( $$(date +%s) - start )) s, log $(SYNTH_PIECE_LOG)"; \
	  exit 1; \
	fi; \
	echo "synth: $(SYNTH_ONE) $(SYNTH_PIECE_NAME) finished in $$(( $$(date +%s) - start )) s"

# Place and route with the OpenROAD flow, outside CI
# The whole block is far past what the host can route, so plain make pnr lays out
# every unit of syn/units.mk, PNR_JOBS at a time, each with its own settings
# there, and fails if any unit misses. DESIGN_NAME lays out one unit. PNR_VARIANT
# keeps a second run of the same unit apart.
PNR_JOBS ?= 1
PNR_CORES ?= $(shell n=$$(( $$(nproc) / $(PNR_JOBS) )); echo $$(( n < 1 ? 1 : n )))
PNR_LIMIT ?= 7200
PNR_VARIANT ?= base
PNR_WORK = $(abspath $(BUILD))/pnr

pnr:
	@test -d "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME does not name the flow"; exit 1; }
	@mkdir -p $(PNR_WORK)
	@units="$(or $(DESIGN_NAME),$(PNR_UNITS))"; \
	echo "pnr: laying out $$units, $(PNR_JOBS) at a time on $(PNR_CORES) cores each"; \
	printf '%s\n' $$units | xargs -P $(PNR_JOBS) -I{} sh -c \
	  '$(MAKE) --no-print-directory pnr_one PNR_ONE={} > $(PNR_WORK)/{}_$(PNR_VARIANT).out 2>&1; \
	   echo "pnr: {} finished"' ; \
	failed=""; \
	for unit in $$units; do \
	  cat $(PNR_WORK)/$${unit}_$(PNR_VARIANT).out; \
	  tail -n 1 $(PNR_WORK)/$${unit}_$(PNR_VARIANT).out | grep -qx "pnr: $$unit passed" \
	    || failed="$$failed $$unit"; \
	done; \
	[ -z "$$failed" ] || { echo "pnr: FAILED:$$failed"; exit 1; }; \
	echo "pnr: every unit passed"

# One layout, started by the pnr target
PNR_ONE_FILES = $(or $(UNIT_FILES),$(UNIT_FILES_$(PNR_ONE)))
PNR_ONE_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(PNR_WORK) NUM_CORES=$(PNR_CORES) \
  FLOW_VARIANT=$(PNR_VARIANT) DESIGN_NAME=$(PNR_ONE) UNIT_FILES="$(PNR_ONE_FILES)" \
  $(PNR_SETTINGS_$(PNR_ONE))
PNR_REPORTS = $(PNR_WORK)/reports/asap7/$(PNR_ONE)/$(PNR_VARIANT)
PNR_LOGS = $(PNR_WORK)/logs/asap7/$(PNR_ONE)/$(PNR_VARIANT)
PNR_RESULTS = $(PNR_WORK)/results/asap7/$(PNR_ONE)/$(PNR_VARIANT)
PNR_LOG = $(PNR_WORK)/$(PNR_ONE)_$(PNR_VARIANT).log

pnr_one:
	@test -n "$(PNR_ONE_FILES)" || { echo "pnr: $(PNR_ONE) is no unit of syn/units.mk"; exit 1; }
	@echo "pnr: $(PNR_ONE) ($(PNR_VARIANT)) on $(PNR_CORES) cores, limit $(PNR_LIMIT) s, log $(PNR_LOG)"
	@echo "pnr: $(PNR_ONE) settings: $(or $(strip $(PNR_SETTINGS_$(PNR_ONE))),none)"
	@start=$$(date +%s); \
	if ! timeout $(PNR_LIMIT) $(PNR_ONE_FLOW) $(PNR_LOGS)/6_report.log $(PNR_RESULTS)/6_final.sdc elapsed > $(PNR_LOG) 2>&1; then \
	  tail -n 20 $(PNR_LOG); \
	  echo "pnr: flow failed or ran past $(PNR_LIMIT) s"; exit 1; \
	fi; \
	echo "pnr: routed after $$(( $$(date +%s) - start )) s, signing off"; \
	rm -f $(PNR_REPORTS)/signoff_summary.txt; \
	if ! $(PNR_ONE_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/signoff.tcl \
	    RUN_LOG_NAME_STEM=signoff > $(PNR_WORK)/$(PNR_ONE)_$(PNR_VARIANT)_signoff.log 2>&1; then \
	  echo "pnr: sign-off script reported a miss or failed, see its log"; \
	fi; \
	syn/pnr_check.sh $(PNR_REPORTS) $(PNR_LOGS)
# Gate-level reset check of the synthesized top in Icarus, outside CI
GATE_NETLIST ?= $(SYNTH_WORK)/results/asap7/$(TOP_u)/base/1_2_yosys.v
GATE_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

gate:
	@test -f $(GATE_NETLIST) || { echo "gate: no netlist at $(GATE_NETLIST), run make synth first"; exit 1; }
	@mkdir -p $(BUILD)/gate
	@echo "gate: compiling $(GATE_NETLIST) with the ASAP7 cell models"
	@iverilog -g2012 -o $(BUILD)/gate/tb_gate_x -s tb_gate_x -I rtl rtl/gfh_pkg.sv \
	  $(GATE_NETLIST) $(GATE_CELLS) dv/macros/*.v dv/gate/tb_gate_x.sv > $(BUILD)/gate/build.log 2>&1 \
	  || { tail -n 20 $(BUILD)/gate/build.log; echo "gate: build failed"; exit 1; }
	@vvp -n $(BUILD)/gate/tb_gate_x | tee $(BUILD)/gate/run.log
	@grep -qx "gate_x: 1 passed, 0 failed" $(BUILD)/gate/run.log

# Lockstep check of a unit netlist against its RTL in Verilator, outside CI
# The unit is named as for make synth, whose netlist it reads. Every input is drawn at
# random each cycle after reset, and every output is compared each cycle. GATE_QUALIFY
# compares a data output only while its valid output is set (out_tdata_o=out_tvalid_o).
GATE_UNIT_WORK = $(abspath $(BUILD))/gate/$(DESIGN_NAME)
GATE_UNIT_NETLIST = $(SYNTH_WORK)/results/asap7/$(DESIGN_NAME)/base/1_2_yosys.v
GATE_UNIT_FILES = $(or $(UNIT_FILES),$(UNIT_FILES_$(DESIGN_NAME)))
GATE_CYCLES ?= 20000
GATE_QUALIFY ?=
GATE_MASK ?=

gate_unit:
	@test -n "$(DESIGN_NAME)" -a -n "$(GATE_UNIT_FILES)" \
	  || { echo "gate_unit: name a unit with DESIGN_NAME and UNIT_FILES"; exit 1; }
	@test -f $(GATE_UNIT_NETLIST) || { echo "gate_unit: no netlist at $(GATE_UNIT_NETLIST), run make synth first"; exit 1; }
	@mkdir -p $(GATE_UNIT_WORK)
	@$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$(abspath $(BUILD))/gate/flow print-LIB_FILES | sed -n 's/^LIB_FILES: //p' | tr ' ' '\n' \
	  | grep '/asap7sc7p5t_' > $(GATE_UNIT_WORK)/libs.txt \
	  || { echo "gate_unit: the flow names no standard cell library"; exit 1; }
	@echo "gate_unit: flattening $(GATE_UNIT_NETLIST) into gates and flops"
	@GATE_LIBS="$$(cat $(GATE_UNIT_WORK)/libs.txt)" GATE_MACROS="$$(echo dv/macros/*.v)" \
	  GATE_NETLIST=$(GATE_UNIT_NETLIST) GATE_TOP=$(DESIGN_NAME) GATE_NAME=$(DESIGN_NAME)_gate \
	  GATE_MODEL=$(GATE_UNIT_WORK)/$(DESIGN_NAME)_gates.v yosys -q -l $(GATE_UNIT_WORK)/model.log \
	  -c dv/gate/gate_model.tcl > /dev/null \
	  || { tail -n 20 $(GATE_UNIT_WORK)/model.log; echo "gate_unit: model failed"; exit 1; }
	@python3 dv/gate/compare_tb.py --model $(GATE_UNIT_WORK)/$(DESIGN_NAME)_gates.v \
	  --unit $(DESIGN_NAME) --gate $(DESIGN_NAME)_gate --cycles $(GATE_CYCLES) \
	  $(addprefix --qualify ,$(GATE_QUALIFY)) $(addprefix --mask ,$(GATE_MASK)) \
	  --output $(GATE_UNIT_WORK)/tb_compare_$(DESIGN_NAME).sv | sed -e 's/^/gate_unit: /'
	@echo "gate_unit: compiling the RTL, the model and the lockstep testbench"
	@verilator --binary --timing --assert --x-assign unique --x-initial unique -Wno-fatal \
	  -Wno-lint -Wno-style -Irtl rtl/gfh_pkg.sv $(sort $(wildcard rtl/common/*.sv)) $(GATE_UNIT_FILES) \
	  $(GATE_UNIT_WORK)/$(DESIGN_NAME)_gates.v dv/macros/*.v $(GATE_UNIT_WORK)/tb_compare_$(DESIGN_NAME).sv \
	  --top-module tb_compare_$(DESIGN_NAME) -Mdir $(GATE_UNIT_WORK)/obj -o sim -j 2 \
	  --output-split-cfuncs 1000 > $(GATE_UNIT_WORK)/build.log 2>&1 \
	  || { tail -n 20 $(GATE_UNIT_WORK)/build.log; echo "gate_unit: build failed"; exit 1; }
	@$(GATE_UNIT_WORK)/obj/sim +verilator+rand+reset+2 +seed=1 > $(GATE_UNIT_WORK)/run.log 2>&1 || true
	@grep '^compare' $(GATE_UNIT_WORK)/run.log | sed -e 's/^/gate_unit: /' || true
	@grep -qx "compare: 1 passed, 0 failed" $(GATE_UNIT_WORK)/run.log

# Gate-level top-level test of the synthesized top in Verilator, outside CI
# Verilator does not take the UDPs of the ASAP7 Verilog cell models, so Yosys builds each
# cell from the Liberty files of the synthesis, and the cells are first checked against the
# PDK models in Icarus. The memory macros keep their models in dv/macros/. The concurrent
# checkers of dv/sva/ are left out because they bind to RTL modules the netlist does not keep.
# Small functions and no C++ optimization keep the compile of the flat netlist within reach.
GATE_TEST ?= gap_request
GATE_SEED ?= 1
GATE_JOBS ?= 2
GATE_TOP_WORK = $(abspath $(BUILD))/gate/top
GATE_PDK_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v)
GATE_TIME = /usr/bin/time -f "%e %M" -o

gate_top:
	@test -f $(GATE_NETLIST) || { echo "gate_top: no netlist at $(GATE_NETLIST), run make synth first"; exit 1; }
	@test -d "$(FLOW_HOME)" || { echo "gate_top: FLOW_HOME does not name the flow"; exit 1; }
	@test -x /usr/bin/time || { echo "gate_top: /usr/bin/time is missing"; exit 1; }
	@mkdir -p $(GATE_TOP_WORK)
	@$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$(abspath $(BUILD))/gate/flow print-LIB_FILES | sed -n 's/^LIB_FILES: //p' | tr ' ' '\n' \
	  | grep '/asap7sc7p5t_' > $(GATE_TOP_WORK)/libs.txt \
	  || { echo "gate_top: the flow names no standard cell library"; exit 1; }
	@echo "gate_top: checking the cells of $$(wc -l < $(GATE_TOP_WORK)/libs.txt) Liberty files against the PDK models"
	@GATE_LIBS="$$(cat $(GATE_TOP_WORK)/libs.txt)" GATE_CELLS=$(GATE_TOP_WORK)/cells.v \
	  yosys -q -l $(GATE_TOP_WORK)/cells.log -c dv/gate/cell_models.tcl > /dev/null
	@python3 dv/gate/cell_check.py --cells $(GATE_TOP_WORK)/cells.v --pdk $(GATE_PDK_CELLS) \
	  --library $(GATE_TOP_WORK)/cells_lib.v --output $(GATE_TOP_WORK)/tb_cell_check.sv
	@iverilog -g2012 -o $(GATE_TOP_WORK)/cell_check -s tb_cell_check $(GATE_TOP_WORK)/cells_lib.v \
	  $(GATE_PDK_CELLS) $(GATE_TOP_WORK)/tb_cell_check.sv > $(GATE_TOP_WORK)/cell_check.build.log 2>&1 \
	  || { tail -n 20 $(GATE_TOP_WORK)/cell_check.build.log; echo "gate_top: cell check build failed"; exit 1; }
	@vvp -n $(GATE_TOP_WORK)/cell_check | tee $(GATE_TOP_WORK)/cell_check.log | grep '^cell_check'
	@grep -qx "cell_check: 1 passed, 0 failed" $(GATE_TOP_WORK)/cell_check.log
	@echo "gate_top: flattening $(GATE_NETLIST) into gates and flops"
	@GATE_LIBS="$$(cat $(GATE_TOP_WORK)/libs.txt)" GATE_MACROS="$$(echo dv/macros/*.v)" \
	  GATE_NETLIST=$(GATE_NETLIST) GATE_TOP=$(TOP_u) GATE_MODEL=$(GATE_TOP_WORK)/$(TOP_u)_gates.v \
	  $(GATE_TIME) $(GATE_TOP_WORK)/model.time yosys -q -l $(GATE_TOP_WORK)/model.log \
	  -c dv/gate/gate_model.tcl > /dev/null \
	  || { tail -n 20 $(GATE_TOP_WORK)/model.log; echo "gate_top: model failed"; exit 1; }
	@read -r seconds kilobytes < $(GATE_TOP_WORK)/model.time; \
	echo "gate_top: model written in $$seconds s, largest process $$(( kilobytes / 1024 )) MB"
	@awk '/ cells$$/ { print "gate_top: " $$1 " gates, flops and macros in the model" }' \
	  $(GATE_TOP_WORK)/$(TOP_u)_gates.v.stat
	@grep -v '^dv/sva/' dv/top/tb_dv.f > $(GATE_TOP_WORK)/tb.f
	@echo "gate_top: compiling the model and the build U testbench, $(GATE_JOBS) jobs"
	@$(GATE_TIME) $(GATE_TOP_WORK)/build.time verilator --binary --timing --assert \
	  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style -Irtl -Idv \
	  rtl/gfh_pkg.sv $(GATE_TOP_WORK)/$(TOP_u)_gates.v dv/macros/*.v -f $(GATE_TOP_WORK)/tb.f \
	  --top-module tb_gfh_top_u -Mdir $(GATE_TOP_WORK)/obj -o sim -j $(GATE_JOBS) \
	  --output-split-cfuncs 1000 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0" \
	  > $(GATE_TOP_WORK)/build.log 2>&1 \
	  || { tail -n 20 $(GATE_TOP_WORK)/build.log; echo "gate_top: build failed"; exit 1; }
	@read -r seconds kilobytes < $(GATE_TOP_WORK)/build.time; \
	echo "gate_top: built in $$seconds s, largest process $$(( kilobytes / 1024 )) MB"
	@echo "gate_top: running $(GATE_TEST) seed $(GATE_SEED)"
	@$(GATE_TIME) $(GATE_TOP_WORK)/run.time $(GATE_TOP_WORK)/obj/sim +verilator+rand+reset+2 \
	  +test=$(GATE_TEST) +seed=$(GATE_SEED) +verilator+seed+$(GATE_SEED) +pcap_dir=$(GATE_TOP_WORK) \
	  > $(GATE_TOP_WORK)/run.log 2>&1 || true
	@grep -vE '^- ' $(GATE_TOP_WORK)/run.log | sed -e 's/^/gate_top: /' || true
	@read -r seconds kilobytes < $(GATE_TOP_WORK)/run.time; \
	echo "gate_top: ran in $$seconds s, largest process $$(( kilobytes / 1024 )) MB"
	@if grep -qE '^%(Error|Fatal)|[1-9][0-9]* failed' $(GATE_TOP_WORK)/run.log \
	    || ! grep -qE ' [0-9]+ passed, 0 failed' $(GATE_TOP_WORK)/run.log; then \
	  tail -n 20 $(GATE_TOP_WORK)/run.log; echo "gate_top: $(GATE_TEST) failed"; exit 1; \
	fi
	@echo "gate_top: $(GATE_TEST) passed on the netlist"

clean:
	rm -rf $(BUILD)
