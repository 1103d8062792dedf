SHELL := /bin/bash
BUILD ?= build
SEED ?= 1
JOBS ?= $(shell nproc)
# the top-level build is the longest step of make ci, so it may take more cores
TOP_JOBS ?= $(JOBS)
VERILATOR ?= verilator
TOP_FILES := rtl/bz_top.f

# unit tests run briefly, so their C++ is compiled without optimization to build fast
UNIT_CFLAGS ?= -O0
# unit tests compile one C++ group per job, and in make ci one group, which takes the least
# processor time; a mutant changes the code of most groups, so the cache serves it little
# beyond the runtime objects, and it compiles one group too
UNIT_GROUPS ?= $(JOBS)
MUTANT_GROUPS ?= 1
# Unit testbenches inline their reference models into loops, which Verilator would unroll
# into up to ten times the C++ (192 MB for the convolution bench). Loops past this many
# statements stay loops, which changes no result and leaves nearly every design loop unrolled.
UNIT_VFLAGS ?= --unroll-stmts 10000
# These benches build 20 to 40 % faster with loops past 1,000 statements kept as loops and
# run no slower, which matters for their many mutants; the dense bench runs eight times
# slower that way.
UNIT_VFLAGS_capture ?= --unroll-stmts 1000
UNIT_VFLAGS_encoder ?= --unroll-stmts 1000
UNIT_VFLAGS_hist ?= --unroll-stmts 1000
UNIT_VFLAGS_readout ?= --unroll-stmts 1000
UNIT_VFLAGS_store ?= --unroll-stmts 1000
# the top's initialization code (__Slow files) holds the long upset target tables, which
# take longer at -O1 than the rest of the model, and runs once, so it is built without
# optimization
TOP_OPT ?= OPT_FAST=-O1 OPT_GLOBAL=-O1 OPT_SLOW=-O0
# the top's C++ is compiled in twice as many groups as the CI build has jobs, so that no
# single group keeps the build waiting; every group parses the 8 MB class header of the
# testbench again, in about 4 s, so more groups cost processor time
TOP_GROUPS ?= 12
VERILATOR_SIM := $(VERILATOR) --binary --timing --assert \
	-Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique
SIM_ARGS = +verilator+seed+$(SEED) +verilator+rand+reset+2 +SEED=$(SEED) +CASES=$(abspath dv/tests/cases)

# Coverage builds write one data file per test into $(BUILD)/coverage. COVERAGE=1 counts
# lines, branches and cover points in every build. TOP_COVERAGE=points counts the cover
# points of the top-level testbench and the lines of rtl/top only, because the units' lines
# are counted by their own benches and the counters of every design line more than double
# the top's simulation time.
COVERAGE ?= 0
TOP_COVERAGE ?= $(COVERAGE)
COVER_FLAGS := --coverage-line --coverage-user
UNIT_COVER := $(if $(filter 1,$(COVERAGE)),$(COVER_FLAGS))
TOP_COVER := $(if $(filter 1,$(TOP_COVERAGE)),$(COVER_FLAGS), \
	$(if $(filter points,$(TOP_COVERAGE)),$(COVER_FLAGS) dv/top/coverage_points.vlt))
ifneq ($(filter 1 points,$(COVERAGE) $(TOP_COVERAGE)),)
SIM_ARGS += +verilator+coverage+file+$(abspath $(BUILD))/coverage/$@.dat
$(shell mkdir -p $(BUILD)/coverage)
endif

UNIT_TESTS := $(sort $(notdir $(wildcard dv/unit/*)))
TOP_TESTS := $(shell sed -e 's/\#.*//' dv/top/tests.list 2>/dev/null)
# tests that make ci leaves out
LONG_TESTS := $(shell sed -e 's/\#.*//' dv/top/tests_long.list 2>/dev/null)

.PHONY: all lint test elab ci accuracy mutants synth gate pnr coverage coverage-report formal formal-% gate-rtl unit-% top-build top-long top-% campaign-long seeds seed-% mutant-% mutants-count clean

all: lint test elab

# verilator -Wall with the waivers in rtl/lint.vlt, then slang with its extra warnings as errors
lint:
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(TOP_FILES) --top-module bz_top
	slang -f $(TOP_FILES) --top bz_top -Wextra -Werror

# yosys elaboration of the shipped design with the SRAM macros as black boxes
elab:
	@mkdir -p $(BUILD)
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab.log -c syn/elab.tcl

# unit tests: dv/unit/<name>/files.f with top module tb_<name>
unit-%:
	@mkdir -p $(BUILD)/unit/$*
	$(VERILATOR_SIM) $(UNIT_COVER) $(or $(UNIT_VFLAGS_$*),$(UNIT_VFLAGS)) -j $(JOBS) --output-groups $(UNIT_GROUPS) -CFLAGS $(UNIT_CFLAGS) \
		-f dv/unit/$*/files.f --top-module tb_$* \
		-Mdir $(BUILD)/unit/$* -o Vtb > $(BUILD)/unit/$*/build.log 2>&1 \
		|| { tail -40 $(BUILD)/unit/$*/build.log; exit 1; }
	@rm -f $(BUILD)/unit/$*/*.gch
	cd $(BUILD)/unit/$* && ./Vtb $(SIM_ARGS) > run.log 2>&1; \
		status=$$?; tail -5 run.log; \
		[ $$status -eq 0 ] && grep -q '^TEST PASSED' run.log

# top-level tests share one build and pick the test by plusarg
# the upset targets are listed from the elaborated design before every build
UPSET_DIR = $(BUILD)/top/upset

top-build:
	@mkdir -p $(BUILD)/top $(UPSET_DIR)
	UPSET_OUT=$(UPSET_DIR) TMPDIR=/tmp yosys -q -l $(UPSET_DIR)/yosys.log -c syn/upset_targets.tcl
	python3 scripts/upset_targets.py --flops $(UPSET_DIR)/flops.json --arrays $(UPSET_DIR)/arrays.json \
		--list $(UPSET_DIR)/targets.txt --include $(UPSET_DIR)/bz_upset_targets.svh
	@rm -f $(UPSET_DIR)/flops.json $(UPSET_DIR)/arrays.json
	$(VERILATOR_SIM) $(TOP_COVER) -j $(TOP_JOBS) --output-groups $(TOP_GROUPS) -MAKEFLAGS "$(TOP_OPT)" \
		-f dv/top/files.f +incdir+$(UPSET_DIR) --top-module tb_top \
		-Mdir $(BUILD)/top -o Vtb > $(BUILD)/top/build.log 2>&1 \
		|| { tail -40 $(BUILD)/top/build.log; exit 1; }
	@rm -f $(BUILD)/top/*.gch

top-%:
	@mkdir -p $(BUILD)/top
	cd $(BUILD)/top && ./Vtb $(SIM_ARGS) +TEST=$* > $*.log 2>&1; \
		status=$$?; tail -5 $*.log; \
		[ $$status -eq 0 ] && grep -q '^TEST PASSED' $*.log

# random upset campaign, judged at the ports against the model; the design's own
# assertions presume no upset, so a failed one is listed and does not stop the run
CAMPAIGN_ARGS = +verilator+error+limit+1000000
CAMPAIGN_CI_UPSETS ?= 800
CAMPAIGN_SEEDS ?= 101 102 103 104 105 106
CAMPAIGN_UPSETS ?= 1500
# these seeds of campaign-long run in a shape of their own: stride 1, two filters, eight
# latents and four decoder filters
CAMPAIGN_SHAPE_SEEDS ?= 103 104
CAMPAIGN_SHAPE ?= 371
# these seeds run with a dead-channel mask of 18 channels: corners, edges, one channel
# whose four neighbors are all masked and channels with one to four live neighbors
CAMPAIGN_MASK_SEEDS ?= 102 104
CAMPAIGN_MASK ?= 910420881D08428B
# these seeds run on the half link, with the widest latents that fit its 32-bit field
# (2 bits for 16 latents, 4 bits for the eight latents of CAMPAIGN_SHAPE)
CAMPAIGN_HALF_SEEDS ?= 101 104 106
# these seeds send the best-choice list in place of the latents, so that 101 runs the
# latents on the half link, 102 the list on the full link, 103 the latents on the full
# link and 104 the list on the half link
CAMPAIGN_BEST_SEEDS ?= 102 104
# these seeds send the super cells, 105 on the full link and 106 on the half link
CAMPAIGN_SUPER_SEEDS ?= 105 106

top-campaign:
	@mkdir -p $(BUILD)/top
	cd $(BUILD)/top && ./Vtb $(SIM_ARGS) $(CAMPAIGN_ARGS) +TEST=campaign +UPSETS=$(CAMPAIGN_CI_UPSETS) \
		> campaign.log 2>&1; \
		status=$$?; grep '^campaign:' campaign.log; \
		grep 'Assertion failed' campaign.log | sed -e 's/^\[[0-9]*\] //' | sort | uniq -c; \
		tail -2 campaign.log; [ $$status -eq 0 ] && grep -q '^TEST PASSED' campaign.log

# several seeds with many upsets each, outside the per-landing check, after make top-build
campaign-long:
	@mkdir -p $(BUILD)/top
	@cd $(BUILD)/top && for seed in $(CAMPAIGN_SEEDS); do \
		shape=; for shaped in $(CAMPAIGN_SHAPE_SEEDS); do \
			if [ $$shaped = $$seed ]; then shape=+CAMPAIGN_SHAPE=$(CAMPAIGN_SHAPE); fi; \
		done; \
		mask=; for masked in $(CAMPAIGN_MASK_SEEDS); do \
			if [ $$masked = $$seed ]; then mask=+CAMPAIGN_MASK=$(CAMPAIGN_MASK); fi; \
		done; \
		half=; for halved in $(CAMPAIGN_HALF_SEEDS); do \
			if [ $$halved = $$seed ]; then half=+CAMPAIGN_HALF; fi; \
		done; \
		best=; for listed in $(CAMPAIGN_BEST_SEEDS); do \
			if [ $$listed = $$seed ]; then best=+CAMPAIGN_BEST; fi; \
		done; \
		for listed in $(CAMPAIGN_SUPER_SEEDS); do \
			if [ $$listed = $$seed ]; then best=+CAMPAIGN_SUPER; fi; \
		done; \
		./Vtb +verilator+seed+$$seed +verilator+rand+reset+2 +SEED=$$seed $(CAMPAIGN_ARGS) \
			+TEST=campaign +UPSETS=$(CAMPAIGN_UPSETS) $$shape $$mask $$half $$best > campaign_long_$$seed.log 2>&1 & \
	done; wait; status=0; for seed in $(CAMPAIGN_SEEDS); do \
		if grep -q '^TEST PASSED' campaign_long_$$seed.log; then result=PASS; else result=FAIL; status=1; fi; \
		grep '^campaign:' campaign_long_$$seed.log | sed -e "s/^campaign:/seed $$seed:/"; \
		grep 'Assertion failed' campaign_long_$$seed.log | sed -e 's/^\[[0-9]*\] //' | sort | uniq -c; \
		echo "seed $$seed: $$result"; \
	done; exit $$status

# every top-level test on more seeds, each seed in its own folder under $(BUILD)/seeds
SEEDS ?= 2 3 4 5 6
SEED_RUNS := $(foreach seed,$(SEEDS),$(TOP_TESTS:%=seed-$(seed)-%) $(LONG_TESTS:%=seed-$(seed)-%))

seeds: top-build
	BUILD=$(BUILD) LOGS=$(BUILD)/seeds/logs CORES=$(PARALLEL) scripts/run_tests.sh $(SEED_RUNS:%=%@1)

# seed-<seed>-<test>
seed-%: override SEED = $(firstword $(subst -, ,$*))
seed-%:
	@mkdir -p $(BUILD)/seeds/$(SEED)
	cd $(BUILD)/seeds/$(SEED) && $(abspath $(BUILD))/top/Vtb $(SIM_ARGS) +TEST=$(patsubst $(SEED)-%,%,$*) \
		> $(patsubst $(SEED)-%,%,$*).log 2>&1; \
		status=$$?; tail -5 $(patsubst $(SEED)-%,%,$*).log; \
		[ $$status -eq 0 ] && grep -q '^TEST PASSED' $(patsubst $(SEED)-%,%,$*).log

PARALLEL ?= 4
CORES ?= $(shell nproc)
BUILD_TARGETS := $(if $(TOP_TESTS),top-build) $(UNIT_TESTS:%=unit-%)
TEST_TARGETS := $(BUILD_TARGETS) $(TOP_TESTS:%=top-%:top-build@1) \
	$(LONG_TESTS:%=top-%:top-build@1) accuracy:top-build@1

test:
	BUILD=$(BUILD) SEED=$(SEED) JOBS=$(JOBS) CORES=$(CORES) scripts/run_tests.sh $(TEST_TARGETS)

# latents of the RTL against the floating-point network on 10,000 frames, after make top-build
accuracy:
	python3 scripts/onnx_accuracy.py generate --dir $(BUILD)/top
	$(MAKE) --no-print-directory top-accuracy
	python3 scripts/onnx_accuracy.py check --dir $(BUILD)/top

# the tests of dv/top/tests_long.list, after make top-build
top-long:
	BUILD=$(BUILD) LOGS=$(BUILD)/long/logs CORES=$(CORES) scripts/run_tests.sh $(LONG_TESTS:%=top-%@1)

# synthesis mapped for delay, the triplication check and pre-placement timing;
# SYNTH_TOP=<unit> times one unit alone
SYNTH_TOP ?= bz_top
SYNTH_DIR = $(abspath $(BUILD))/$(if $(filter bz_top,$(SYNTH_TOP)),synth,synth-$(SYNTH_TOP))
# instances of bz_top that must each keep triplicated registers in the netlist
TMR_UNITS := u_rst_sync u_rst_sync_store u_timing u_encoder u_decoder u_decoder.u_dense \
	u_decoder.u_tconv u_decoder.u_error u_framer u_store u_dec_store u_buffer u_readout u_i2c \
	u_regfile u_seu u_hist u_watchdog

synth:
	@mkdir -p $(SYNTH_DIR)
	SYNTH_TOP=$(SYNTH_TOP) SYNTH_OUT=$(SYNTH_DIR) TMPDIR=/tmp /usr/bin/time -v -o $(SYNTH_DIR)/synth_time.txt \
		yosys -q -l $(SYNTH_DIR)/synth.log -c syn/synth.tcl
	@grep -E 'Elapsed|Maximum resident' $(SYNTH_DIR)/synth_time.txt
	python3 scripts/check_tmr.py $(SYNTH_DIR)/$(SYNTH_TOP).json $(SYNTH_TOP) \
		$(if $(filter bz_top,$(SYNTH_TOP)),$(TMR_UNITS:%=--expect %),--allow-none)
	SYNTH_TOP=$(SYNTH_TOP) SYNTH_OUT=$(SYNTH_DIR) openroad -no_init -exit syn/sta.tcl \
		> $(SYNTH_DIR)/sta.log 2>&1; status=$$?; tail -3 $(SYNTH_DIR)/sta.log; [ $$status -eq 0 ]
	@cat $(SYNTH_DIR)/sta_drv.txt $(SYNTH_DIR)/sta_summary.txt $(SYNTH_DIR)/sta_wns.txt
	@grep -q '^timing checks passed' $(SYNTH_DIR)/sta.log

# gate-level test of the netlist of make synth in Icarus, from X, with the own SRAM models
GATE_NETLIST ?= $(abspath $(BUILD))/synth/bz_top.v
GATE_ARGS ?=
STDCELL_VERILOG = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog

gate:
	@test -f $(GATE_NETLIST) || { echo "no netlist at $(GATE_NETLIST), run make synth first"; exit 1; }
	@mkdir -p $(BUILD)/gate
	iverilog -g2012 -gno-specify -s tb_gate -o $(BUILD)/gate/sim dv/gate/tb_gate.sv \
		dv/gate/sram_models.v $(GATE_NETLIST) $(STDCELL_VERILOG)/sg13g2_stdcell.v \
		$(STDCELL_VERILOG)/sg13g2_udp.v > $(BUILD)/gate/build.log 2>&1 \
		|| { tail -20 $(BUILD)/gate/build.log; exit 1; }
	/usr/bin/time -f '%e s, %M kB' vvp -n $(BUILD)/gate/sim +CASES=dv/tests/cases $(GATE_ARGS) \
		> $(BUILD)/gate/run.log 2>&1; status=$$?; grep -v '^at cycle' $(BUILD)/gate/run.log | tail -8; \
		[ $$status -eq 0 ] && grep -q '^TEST PASSED' $(BUILD)/gate/run.log

# the testbench of make gate on the rtl in verilator, two-state, to check the testbench itself
gate-rtl:
	@mkdir -p $(BUILD)/gate-rtl
	$(VERILATOR_SIM) -j $(JOBS) -MAKEFLAGS "$(TOP_OPT)" -DBZ_GATE_RTL -f $(TOP_FILES) dv/gate/tb_gate.sv \
		--top-module tb_gate -Mdir $(BUILD)/gate-rtl -o Vtb > $(BUILD)/gate-rtl/build.log 2>&1 \
		|| { tail -40 $(BUILD)/gate-rtl/build.log; exit 1; }
	$(BUILD)/gate-rtl/Vtb $(SIM_ARGS) +CASES=dv/tests/cases $(GATE_ARGS) > $(BUILD)/gate-rtl/run.log 2>&1; \
		status=$$?; grep -v '^at cycle' $(BUILD)/gate-rtl/run.log | tail -5; \
		[ $$status -eq 0 ] && grep -q '^TEST PASSED' $(BUILD)/gate-rtl/run.log

# place and route of single blocks with the OpenROAD flow, outside the per-landing check
PNR_BLOCK ?= bz_latency_buffer bz_capture_lane bz_capture_mask bz_scorer bz_conv_filter \
	bz_dense_latent bz_dec_dense_group bz_dec_tconv_filter bz_dec_error bz_dec_act_delay bz_trig_framer \
	bz_score_hist bz_watchdog bz_best_choice bz_super_cells
PNR_CORES ?= 4

pnr:
	@status=0; for block in $(PNR_BLOCK); do \
		mkdir -p $(BUILD)/pnr/$$block; \
		( cd $(BUILD)/pnr/$$block && $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
			DESIGN_CONFIG=$(abspath syn/pnr/config.mk) PNR_BLOCK=$$block NUM_CORES=$(PNR_CORES) \
			> flow.log 2>&1 ) || { tail -20 $(BUILD)/pnr/$$block/flow.log; status=1; }; \
	done; \
	python3 scripts/pnr_report.py --work $(BUILD)/pnr $(PNR_BLOCK) && [ $$status -eq 0 ]

# line and branch coverage of rtl/ over every test, with the exclusions in dv/coverage_exclusions.txt,
# and every cover point of the test plan hit
coverage:
	@rm -rf $(BUILD)/coverage
	-$(MAKE) --no-print-directory test COVERAGE=1
	$(MAKE) --no-print-directory coverage-report

coverage-report:
	python3 scripts/coverage.py --exclusions dv/coverage_exclusions.txt --minimum 90 \
		--outside dv/coverage_outside.txt --plan doc/test_plan.rst $(wildcard $(BUILD)/coverage/*.dat)

# one-line rtl faults from dv/mutants/table.tsv, each against the test that should catch it
mutants:
	@mkdir -p $(BUILD)
	BUILD=$(BUILD) MUTANT_JOBS=$(PARALLEL) scripts/mutants.sh run | sort > $(BUILD)/mutants.txt
	cat $(BUILD)/mutants.txt
	scripts/mutants.sh verdict $(BUILD)/mutants.txt

# one row on its own, and the count over all rows once each has run
MUTANT_BUILD_JOBS ?= 2

mutant-%:
	@mkdir -p $(BUILD)/mutants
	BUILD=$(BUILD) BUILD_JOBS=$(MUTANT_BUILD_JOBS) BUILD_GROUPS=$(MUTANT_GROUPS) scripts/mutants.sh run $* > $(BUILD)/mutants/$*.result
	cat $(BUILD)/mutants/$*.result
	scripts/mutants.sh judge $(BUILD)/mutants/$*.result

mutants-count:
	cat $(MUTANT_IDS:%=$(BUILD)/mutants/%.result) | sort > $(BUILD)/mutants.txt
	scripts/mutants.sh count $(BUILD)/mutants.txt

# symbiyosys proofs, one per .sby file
FORMAL_PROOFS := $(sort $(basename $(notdir $(wildcard dv/formal/*.sby))))

formal: $(FORMAL_PROOFS:%=formal-%)

formal-%:
	@mkdir -p $(BUILD)/formal
	cd dv/formal && sby -f -d $(abspath $(BUILD))/formal/$* $*.sby > /dev/null; \
		status=$$?; tail -3 $(abspath $(BUILD))/formal/$*/logfile.txt; [ $$status -eq 0 ]

# everything the per-landing check runs, with one closing count
MUTANT_IDS := $(shell tail -n +2 dv/mutants/table.tsv | cut -f1)

# the first row of each unit fills the compiler cache with the runtime objects that its other
# rows then use, and every row builds on one core
MUTANT_FIRST := $(shell awk -F'\t' 'NR > 1 && !($$7 in first) { first[$$7] = $$1; print "mutant-" $$1 "@1" }' \
	dv/mutants/table.tsv)
MUTANT_REST := $(shell awk -F'\t' 'NR > 1 { if ($$7 in first) print "mutant-" $$1 ":mutant-" first[$$7] "@1"; \
	else first[$$7] = $$1 }' dv/mutants/table.tsv)

# ready targets start in list order: the top-level build, then the proofs, unit tests and
# first mutant of each unit, which fill the cores while it builds and unlock the other
# mutants, then the top-level tests longest first and the remaining mutants; a proof runs
# one solver process, so it holds one core
comma := ,
empty :=
space := $(empty) $(empty)
after = $(subst $(space),$(comma),$(strip $(1)))
COVERAGE_RUNS := $(if $(TOP_TESTS),top-build) $(TOP_TESTS:%=top-%) $(UNIT_TESTS:%=unit-%)
CI_TOP_JOBS ?= 6
# the top-level build keeps its cores busy only while compiling, so it holds fewer slots
# than its compiler jobs and the unit tests and mutants fill the rest during verilation
CI_TOP_SLOTS ?= 4
CI_TARGETS := $(if $(TOP_TESTS),top-build@$(CI_TOP_SLOTS)) \
	$(FORMAL_PROOFS:%=formal-%@1) $(UNIT_TESTS:%=unit-%@1) $(MUTANT_FIRST) \
	$(TOP_TESTS:%=top-%:top-build@1) accuracy:top-build@1 \
	$(MUTANT_REST) lint@1 elab@1 \
	coverage-report:$(call after,$(COVERAGE_RUNS))@1 mutants-count:$(call after,$(MUTANT_IDS:%=mutant-%))@1

# every build goes through one compiler cache, which starts empty, so the unit tests and
# mutants share the verilator runtime objects; the cache is capped at 2 GB, because a
# landing machine's disk may be small
ci:
	@rm -rf $(BUILD)/coverage $(BUILD)/mutants $(BUILD)/ccache
	OBJCACHE=$(if $(shell command -v ccache),ccache) CCACHE_DIR=$(abspath $(BUILD))/ccache CCACHE_BASEDIR=$(CURDIR) \
		CCACHE_MAXSIZE=2G MUTANT_BUILD_JOBS=1 UNIT_GROUPS=1 BUILD=$(BUILD) SEED=$(SEED) COVERAGE=1 \
		TOP_COVERAGE=points JOBS=$(JOBS) TOP_JOBS=$(CI_TOP_JOBS) CORES=$(CORES) scripts/run_tests.sh $(CI_TARGETS)

clean:
	rm -rf $(BUILD)
