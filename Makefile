SHELL := /bin/bash
MAKEFILE_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
.SHELLFLAGS := -eu -o pipefail -c
.DELETE_ON_ERROR:

BUILD ?= build
JOBS ?= $(shell nproc)
SEED ?= 1
# Wall-clock limits only, which catch a hung tool. They are sized for CI, where the coverage builds
# share the machine with the mutant copies, and the cycle watchdog of each test is what fails a test.
BUILD_TIMEOUT ?= 2400
TOP_BUILD_TIMEOUT ?= 3600
RUN_TIMEOUT ?= 1200

SHIPPED := full pnr
SV_SOURCES := $(sort $(shell find rtl dv -name '*.sv' -o -name '*.svh'))

# a unit test is built on its own, and the top-level tests share one build of dv/top/files.f
UNIT_TESTS := $(notdir $(patsubst %/files.f,%,$(wildcard dv/unit/*/files.f)))
TOP_TESTS := $(notdir $(patsubst %/,%,$(dir $(wildcard dv/top/*/tb_*.sv))))
TESTS := $(UNIT_TESTS) $(TOP_TESTS)
ifneq ($(words $(TESTS)),$(words $(sort $(TESTS))))
  $(error a test name is used under both dv/unit and dv/top)
endif

VERILATE := verilator --binary --timing --assert --x-assign unique --x-initial unique \
  -Wno-fatal -O1

# coverage instrumentation
# COVERAGE=1 builds every test with line coverage of rtl/ and the covergroups of dv/cover, so make
# coverage only merges what make test left. CI sets it.
COVERAGE ?= 0
COVER_SOURCES := $(sort $(wildcard dv/cover/*_cover.sv))
COVER_COMMON := $(filter-out $(COVER_SOURCES),$(sort $(wildcard dv/cover/*.sv)))
COVER_BUILD := $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user dv/cover/coverage.vlt \
  $(COVER_COMMON))
# dv/cover/NAME_cover.sv is bound into module NAME and joins a build that holds rtl/NAME.sv, because
# its bind names the packages of that module
cover_sources = $(if $(filter 1,$(COVERAGE)),$$(for source in $(COVER_SOURCES); do \
  grep -qxF "rtl/$$(basename $$source _cover.sv).sv" $(1) && echo $$source; done))
COVER_RUN = $(if $(filter 1,$(COVERAGE)),+verilator+coverage+file+$(@D)/coverage.dat)

# each build and run adds a line of wall, user and system seconds to the times file of its folder
measure = $(if $(wildcard /usr/bin/time),/usr/bin/time -a -o $(@D)/times -f '$(1) %e %U %S')

# slang lists the modules that nothing instantiates, and each of them is checked as a top
list_tops = sed -n '/^Top level design units:/,/^$$/s/^ \+//p'

# a module named in syn/latch_waivers.txt, followed by the reason, may hold latches
LATCH_WAIVERS := $(wildcard syn/latch_waivers.txt)
LATCH_WAIVED := $(foreach module,$(if $(LATCH_WAIVERS),$(shell sed -n \
  's/^\([A-Za-z0-9_]\+\)[[:space:]]\+[^[:space:]].*/\1/p' $(LATCH_WAIVERS))),$(module)/* %d)

# read_slang drives a variable that has no driver from a constant x through a buffer
elab_script = read_slang -f $(1) --top $(2); hierarchy -check -top $(2); proc; \
  select -assert-none t:\$$*latch* $(LATCH_WAIVED); flatten; check -assert; \
  setundef -anyconst; select -assert-none t:\$$anyconst %co %co t:\$$buf %i %co:+[Y] w:* %i

.PHONY: all lint format format-check test elab coverage mutants mutants-ci mutant-rows model \
  counterexample clean top-pnr FORCE

all: lint test elab

# lint

lint: format-check $(SHIPPED:%=lint-%)

lint-%: rtl/hfh_%.f FORCE
	@mkdir -p $(BUILD)/lint
	@echo "slang $<"
	@slang -f syn/slang.f -f $< | tee $(BUILD)/lint/$*.slang.log
	@tops=$$($(list_tops) $(BUILD)/lint/$*.slang.log); \
	if [ -z "$$tops" ]; then echo "lint $*: slang reported no top module" >&2; exit 1; fi; \
	failed=0; \
	for top in $$tops; do \
	  echo "verilator lint $< $$top"; \
	  verilator --lint-only --quiet -Wall syn/lint_waivers.vlt -f $< --top-module $$top || failed=1; \
	done; \
	exit $$failed

format:
	verible-verilog-format --inplace $(SV_SOURCES)

format-check:
	@mkdir -p $(BUILD)
	@echo "verible format check, $(words $(SV_SOURCES)) files"
	@# verible exits 0 on a file it cannot parse, so its syntax errors fail the check here
	@verible-verilog-format --verify --inplace $(SV_SOURCES) 2> $(BUILD)/format-check.log || \
	  { cat $(BUILD)/format-check.log >&2; exit 1; }
	@if grep -q 'syntax error' $(BUILD)/format-check.log; then \
	  cat $(BUILD)/format-check.log >&2; exit 1; fi

# elaboration

elab: $(SHIPPED:%=elab-%)

elab-%: rtl/hfh_%.f FORCE
	@mkdir -p $(BUILD)/elab
	@slang -f $< > $(BUILD)/elab/$*.slang.log || { cat $(BUILD)/elab/$*.slang.log; exit 1; }
	@tops=$$($(list_tops) $(BUILD)/elab/$*.slang.log); \
	if [ -z "$$tops" ]; then echo "elab $*: slang reported no top module" >&2; exit 1; fi; \
	failed=0; \
	for top in $$tops; do \
	  log=$(BUILD)/elab/$*.$$top.log; \
	  if yosys -q -l $$log -p "$(call elab_script,$<,$$top)"; then \
	    echo "elab $< $$top: passed"; \
	  else \
	    echo "elab $< $$top: FAILED, see $$log" >&2; \
	    failed=1; \
	  fi; \
	done; \
	exit $$failed

# tests

# a test listed in dv/known_failing.txt as NAME FIGURE[,FIGURE...] REASON is known failing when it
# misses some of those figures and fails nothing else. A figure failed-at:CHECK excuses a fail only
# when the test stopped at CHECK, the text of its TEST FAILED line before the first colon with
# hyphens for spaces, which a test that checks a defect not yet mended is listed with
test:
	@if [ -z "$(TESTS)" ]; then echo "no test found under dv/unit or dv/top" >&2; exit 1; fi
	@rm -f $(TESTS:%=$(BUILD)/test/%/result) $(TESTS:%=$(BUILD)/test/%/coverage.dat)
	@echo "test: $(words $(TESTS)) tests, $(JOBS) jobs"
	@$(MAKE) --no-print-directory -j$(JOBS) $(if $(TOP_TESTS),$(BUILD)/top/status) \
	  $(TESTS:%=$(BUILD)/test/%/result)
	@passed=0; failed=0; unexpected=0; \
	for test in $(TESTS); do \
	  result=$$(cat $(BUILD)/test/$$test/result); \
	  read -r figures reason <<< "$$(if [ -f dv/known_failing.txt ]; then \
	    sed -n "s/^$$test[[:space:]]\+//p" dv/known_failing.txt | head -n 1; fi)"; \
	  excused=0; \
	  failed_at=$$(sed -n '1s/^TEST FAILED: \([^:]*\):.*/\1/p' $(BUILD)/test/$$test/failed 2> /dev/null | \
	    tr ' ' -); \
	  if [ "$$result" = fail ] && [ -n "$$failed_at" ] && [ -n "$$reason" ]; then \
	    case ",$$figures," in *",failed-at:$$failed_at,"*) excused=1; result="fail at $$failed_at" ;; esac; \
	  fi; \
	  if [ "$${result%% *}" = missed ] && [ -n "$$reason" ]; then \
	    excused=1; \
	    for figure in $${result#missed }; do \
	      case ",$$figures," in *",$$figure,"*) ;; *) excused=0 ;; esac; \
	    done; \
	  fi; \
	  if [ "$$result" = pass ]; then \
	    passed=$$((passed + 1)); \
	    printf 'PASS           %s%s\n' $$test "$${figures:+ (listed as known failing)}"; \
	  elif [ $$excused -eq 1 ]; then \
	    failed=$$((failed + 1)); \
	    printf 'KNOWN FAILING  %s (%s): %s\n' $$test "$$result" "$$reason"; \
	  else \
	    failed=$$((failed + 1)); unexpected=$$((unexpected + 1)); \
	    printf 'FAIL           %s (%s), see %s\n' $$test "$$result" $(BUILD)/test/$$test; \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed" | tee $(BUILD)/test/summary.txt; \
	[ $$unexpected -eq 0 ]

# result is pass, missed FIGURE..., fail, no-build or time-out, read from the exit status and the
# last line that is not one of the simulator's own "- " lines. A test passes on exit 0 with
# TEST PASSED, and one that exits 0 with TEST MISSED and the customer figures it measured and
# missed has failed nothing else
run_test = \
  rm -f $(@D)/coverage.dat; \
  $(call measure,run) timeout -k 10 $(RUN_TIMEOUT) $(1) +verilator+seed+$(SEED) \
    +verilator+rand+reset+2 +seed=$(SEED) $(COVER_RUN) $(2) < /dev/null > $(@D)/run.log 2>&1 \
    || status=$$?; \
  last=$$(grep -v '^- ' $(@D)/run.log | tail -n 1 || true); \
  grep -m 1 '^TEST FAILED: ' $(@D)/run.log > $(@D)/failed || true; \
  if [ $$status -eq 124 ]; then echo time-out > $@; \
  elif [ $$status -ne 0 ]; then echo fail > $@; \
  else \
    case "$$last" in \
      "TEST PASSED") echo pass ;; \
      "TEST MISSED "?*) echo "missed $${last\#TEST MISSED }" ;; \
      *) echo fail ;; \
    esac > $@; \
  fi

$(UNIT_TESTS:%=$(BUILD)/test/%/result): $(BUILD)/test/%/result: FORCE
	@rm -f $@ $(@D)/times; mkdir -p $(@D)
	@status=0; \
	$(call measure,build) timeout -k 10 $(BUILD_TIMEOUT) $(VERILATE) -j 2 --top-module tb_$* \
	  -Mdir $(@D) -f dv/unit/$*/files.f $(COVER_BUILD) $(call cover_sources,dv/unit/$*/files.f) \
	  > $(@D)/build.log 2>&1 || status=$$?; \
	if [ $$status -ne 0 ]; then \
	  echo no-build > $@; \
	  exit 0; \
	fi; \
	$(call run_test,$(@D)/Vtb_$*,)

# tb_top holds every test module of dv/top and starts the one named by +test, and its C++ is
# compiled on every core because the whole block is the longest build of the suite, so make test
# starts it ahead of the unit tests
$(BUILD)/top/status: FORCE
	@rm -f $@ $(@D)/times; mkdir -p $(@D)
	@status=0; \
	$(call measure,build) timeout -k 10 $(TOP_BUILD_TIMEOUT) $(VERILATE) -j $(JOBS) \
	  --top-module tb_top -Mdir $(@D) -f dv/top/files.f $(sort $(wildcard dv/top/*/tb_*.sv)) \
	  $(COVER_BUILD) $(call cover_sources,rtl/hfh.f) > $(@D)/build.log 2>&1 || status=$$?; \
	if [ $$status -eq 0 ]; then echo built > $@; else echo no-build > $@; fi

$(TOP_TESTS:%=$(BUILD)/test/%/result): $(BUILD)/test/%/result: $(BUILD)/top/status FORCE
	@rm -f $@ $(@D)/times; mkdir -p $(@D)
	@status=0; \
	if [ "$$(cat $(BUILD)/top/status)" != built ]; then \
	  echo no-build > $@; \
	  exit 0; \
	fi; \
	$(call run_test,$(BUILD)/top/Vtb_top,+test=$*)

# One top-level test, named by TOP_TEST, on a tb_top built at the configuration of rtl/hfh_pnr.f in
# a folder of its own. It is kept outside make test and CI because a second tb_top build would
# double the suite's longest build.
TOP_PNR_DEFINES = $(shell sed -n 's/^\(+define+[^[:space:]]*\).*/\1/p' rtl/hfh_pnr.f)

top-pnr:
	@if [ -z "$(filter $(TOP_TEST),$(TOP_TESTS))" ]; then \
	  echo "top-pnr: TOP_TEST=$(TOP_TEST) names no test of dv/top" >&2; exit 1; fi
	@$(MAKE) --no-print-directory $(BUILD)/top_pnr/test/$(TOP_TEST)/result
	@result=$$(cat $(BUILD)/top_pnr/test/$(TOP_TEST)/result); \
	echo "top-pnr $(TOP_TEST): $$result, see $(BUILD)/top_pnr/test/$(TOP_TEST)/run.log"; \
	[ "$$result" = pass ]

$(BUILD)/top_pnr/status: FORCE
	@rm -f $@ $(@D)/times; mkdir -p $(@D)
	@status=0; \
	$(call measure,build) timeout -k 10 $(TOP_BUILD_TIMEOUT) $(VERILATE) -j $(JOBS) \
	  --top-module tb_top -Mdir $(@D) $(TOP_PNR_DEFINES) -f dv/top/files.f \
	  $(sort $(wildcard dv/top/*/tb_*.sv)) > $(@D)/build.log 2>&1 || status=$$?; \
	if [ $$status -eq 0 ]; then echo built > $@; else echo no-build > $@; fi

$(BUILD)/top_pnr/test/%/result: $(BUILD)/top_pnr/status FORCE
	@rm -f $@ $(@D)/times; mkdir -p $(@D)
	@status=0; \
	if [ "$$(cat $(BUILD)/top_pnr/status)" != built ]; then \
	  echo no-build > $@; \
	  exit 0; \
	fi; \
	$(call run_test,$(BUILD)/top_pnr/Vtb_top,+test=$*)

# coverage

coverage:
	@mkdir -p $(BUILD)/coverage
	@missing=0; data=; \
	for test in $(TESTS); do \
	  if [ ! -f $(BUILD)/test/$$test/result ]; then \
	    echo "coverage: $$test has no result, so make test must run first" >&2; missing=1; \
	  elif [ -f $(BUILD)/test/$$test/coverage.dat ]; then \
	    data="$$data $(BUILD)/test/$$test/coverage.dat"; \
	  elif [[ "$$(cat $(BUILD)/test/$$test/result)" =~ ^(pass|missed) ]]; then \
	    echo "coverage: $$test ran to its end but left no coverage data" >&2; missing=1; \
	  else \
	    echo "$$test $$(cat $(BUILD)/test/$$test/result)"; \
	  fi; \
	done > $(BUILD)/coverage/without_data.txt; \
	[ $$missing -eq 0 ]; \
	verilator_coverage --write $(BUILD)/coverage/merged.dat $$data
	@perl dv/cover/report.pl --data $(BUILD)/coverage/merged.dat \
	  --exclusions dv/coverage_exclusions.txt --unhit dv/cover/unhit_bins.txt \
	  --without $(BUILD)/coverage/without_data.txt \
	  --target 90 $(COVER_SOURCES) | tee $(BUILD)/coverage/report.txt

# mutants

mutants:
	@bash dv/mutants/run.sh

mutants-ci:
	@bash dv/mutants/run.sh --ci

# applies and runs every row without the baseline and the table, for CI to start beside make test
mutant-rows:
	@bash dv/mutants/run.sh --rows

# protocol models

model counterexample:
	@$(MAKE) -C dv/model $@

clean:
	rm -rf $(BUILD)

FORCE:

# synthesis

include $(MAKEFILE_DIR)syn/synth.mk
include $(MAKEFILE_DIR)syn/pnr.mk
include $(MAKEFILE_DIR)syn/gate.mk

# formal proofs

# each entry is FILE-TASK, a sby file under dv/formal and one of its tasks
FORMAL_PROOFS := buf-pool buf-links ring-publish fanout-order
FORMAL_TIMEOUT ?= 600
FORMAL_JOBS ?= 2

.PHONY: formal

# the proofs run two at a time, and one named in dv/known_failing.txt with its reason is reported
# without failing the target
formal:
	@$(MAKE) --no-print-directory -j$(FORMAL_JOBS) $(FORMAL_PROOFS:%=$(BUILD)/formal/%.status)
	@failed=0; \
	for proof in $(FORMAL_PROOFS); do \
	  read -r result seconds < $(BUILD)/formal/$$proof.status; \
	  reason=$$(if [ -f dv/known_failing.txt ]; then \
	    sed -n "s/^formal-$$proof[[:space:]]\+//p" dv/known_failing.txt | head -n 1; fi); \
	  if [ "$$result" = PASS ]; then \
	    echo "formal $$proof: $$result in $$seconds s$${reason:+ (listed as known failing)}"; \
	  elif [ -n "$$reason" ]; then \
	    echo "formal $$proof: KNOWN FAILING ($$result in $$seconds s): $$reason"; \
	  else \
	    echo "formal $$proof: $$result in $$seconds s, see $(BUILD)/formal/$$proof.log"; failed=1; \
	  fi; \
	done; \
	exit $$failed

# a proof passes only on a PASS status from sby, and an undecided or timed out proof fails;
# sby copies the sources it names into its work folder, so it runs from dv/formal
$(BUILD)/formal/%.status: FORCE
	@rm -f $@; mkdir -p $(@D)
	@file=$(firstword $(subst -, ,$*)); task=$(lastword $(subst -, ,$*)); \
	dir=$(abspath $(BUILD))/formal/$*; \
	start=$$(date +%s); status=0; \
	(cd dv/formal && timeout -k 10 $(FORMAL_TIMEOUT) sby -f -d $$dir $$file.sby $$task) \
	  > $(BUILD)/formal/$*.log 2>&1 || status=$$?; \
	result=$$(awk '{ print $$1 }' $$dir/status 2> /dev/null || true); \
	if [ $$status -eq 124 ]; then result=TIMEOUT; fi; \
	echo "$${result:-ERROR} $$(( $$(date +%s) - start ))" > $@
