# gate-level checks of a synth-unit netlist, outside CI
GATE_UNIT ?= hfh
GATE_FILELIST ?= rtl/hfh_pnr.f
GATE_RESULTS = $(SYNTH_DIR)/$(GATE_UNIT)/results/asap7/$(GATE_UNIT)/base
GATE_NETLIST ?= $(firstword $(wildcard $(GATE_RESULTS)/1_synth.v) $(GATE_RESULTS)/1_2_yosys.v)
GATE_DIR = $(BUILD)/gate/$(GATE_UNIT)
GATE_BUILD_TIMEOUT ?= 3600
GATE_CONE_MEMORY ?= 7340032
GATE_XSTART_MEMORY ?= 12582912
GATE_RUN_TIMEOUT ?= 3600

GATE_DEFINES = $(shell sed -n 's/^\(+define+[^[:space:]]*\).*/\1/p' $(GATE_FILELIST))
GATE_STDCELL = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_COMBINATIONAL = $(addprefix $(GATE_STDCELL)/,asap7sc7p5t_AO_RVT_TT_201020.v \
  asap7sc7p5t_OA_RVT_TT_201020.v asap7sc7p5t_SIMPLE_RVT_TT_201020.v \
  asap7sc7p5t_INVBUF_RVT_TT_201020.v)
GATE_MACROS = $(wildcard syn/models/fake*.sv)
GATE_LIBERTY = $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/,asap7sc7p5t_AO_RVT_TT_nldm_211120.lib.gz \
  asap7sc7p5t_OA_RVT_TT_nldm_211120.lib.gz asap7sc7p5t_SIMPLE_RVT_TT_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_TT_nldm_220122.lib.gz asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib)
# Icarus reads the library's own flops, Verilator the restated ones
GATE_ICARUS_MODELS = $(GATE_COMBINATIONAL) $(GATE_STDCELL)/asap7sc7p5t_SEQ_RVT_TT_220101.v \
  $(GATE_MACROS)
GATE_VERILATOR_MODELS = $(GATE_COMBINATIONAL) $(GATE_STDCELL)/dff.v dv/gate/asap7_seq_verilator.v \
  $(GATE_MACROS)
# the C++ of a netlist is compiled without optimization to shorten the build
GATE_VERILATOR_FLAGS = -Wno-SPECIFYIGN -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0

.PHONY: gate gate-xstart gate-cone gate-smoke gate-smoke-rtl gate-inputs

# both checks run, and either failing fails the target, while a unit other than hfh has only
# the x-start check
gate:
	@failed=; \
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) gate-xstart || failed="$$failed x-start"; \
	if [ $(GATE_UNIT) = hfh ]; then \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) gate-smoke || failed="$$failed top_smoke"; \
	else echo "gate $(GATE_UNIT): top_smoke needs the whole block, so only the x-start check ran"; fi; \
	if [ -n "$$failed" ]; then echo "gate $(GATE_UNIT): failed:$$failed" >&2; exit 1; fi; \
	echo "gate $(GATE_UNIT): passed on $(GATE_NETLIST)"

# the netlist, the models, and for hfh the port roles from hfh_pkg, which also fix every port
# width of the netlist
gate-inputs:
	@if [ -z "$(GATE_NETLIST)" ] || [ ! -s "$(GATE_NETLIST)" ]; then \
	  echo "gate $(GATE_UNIT): no netlist at $(or $(GATE_NETLIST),$(GATE_RESULTS)), run make synth-unit UNIT=$(GATE_UNIT) SYNTH_FILELIST=$(GATE_FILELIST) first or give GATE_NETLIST" >&2; \
	  exit 1; fi
	@if [ -z "$${FLOW_HOME:-}" ]; then echo "gate: FLOW_HOME is not set" >&2; exit 1; fi
	@for model in $(GATE_COMBINATIONAL) $(GATE_STDCELL)/asap7sc7p5t_SEQ_RVT_TT_220101.v \
	  $(GATE_STDCELL)/dff.v $(GATE_LIBERTY); do \
	  [ -s $$model ] || { echo "gate: cell model $$model is missing" >&2; exit 1; }; done
	@if [ -z "$(GATE_MACROS)" ]; then echo "gate: no macro model under syn/models" >&2; exit 1; fi
	@rm -rf $(GATE_DIR)/rules; mkdir -p $(GATE_DIR)/rules
	@if [ $(GATE_UNIT) = hfh ]; then \
	  $(VERILATE) --top-module tb_gate_rules -Mdir $(GATE_DIR)/rules $(GATE_DEFINES) rtl/hfh_pkg.sv \
	    dv/gate/hfh_gate_rules.sv > $(GATE_DIR)/rules/build.log 2>&1 || { \
	    cat $(GATE_DIR)/rules/build.log; exit 1; }; \
	  $(GATE_DIR)/rules/Vtb_gate_rules | grep -v '^- ' > $(GATE_DIR)/rules/rules.txt; \
	  [ -s $(GATE_DIR)/rules/rules.txt ]; \
	  perl dv/gate/xstart_ports.pl --netlist $(GATE_NETLIST) --top hfh \
	    --rules $(GATE_DIR)/rules/rules.txt --out $(GATE_DIR)/rules/xstart_ports.vh \
	    --cone $(GATE_DIR)/rules/wrapper.v; \
	else \
	  perl dv/gate/xstart_ports.pl --netlist $(GATE_NETLIST) --top $(GATE_UNIT) \
	    --out $(GATE_DIR)/rules/xstart_ports.vh --cone $(GATE_DIR)/rules/wrapper.v; \
	fi

# Both simulators take the combinational cells as assignments, because a module per cell takes
# Verilator far longer to build and Icarus more memory to run. The Verilator build of the hfh_ring
# netlist, stopped unfinished after 17 minutes with a module per cell, took under 4 minutes this
# way with its C++ compiled without optimization. Every rewritten cell type is first compared with
# its model in Icarus.
define gate_rewrite
	@perl dv/gate/cells_to_assigns.pl --check --netlist $(2) --models $(GATE_COMBINATIONAL) \
	  --out $(1)/tb_gate_cells.v
	@iverilog -g2012 -o $(1)/cells.vvp -s tb_gate_cells $(1)/tb_gate_cells.v \
	  $(GATE_COMBINATIONAL) > $(1)/cells.log 2>&1 || { cat $(1)/cells.log; exit 1; }
	@vvp -n $(1)/cells.vvp < /dev/null > $(1)/cells.log 2>&1 || { cat $(1)/cells.log; exit 1; }
	@# tee to /dev/stderr would truncate a log file that make's output is redirected to
	@grep -v '\$$finish called' $(1)/cells.log | tail -n 2 > $(1)/cells.tail
	@cat $(1)/cells.tail
	@tail -n 1 $(1)/cells.tail | grep -qx 'TEST PASSED'
	@perl dv/gate/cells_to_assigns.pl --netlist $(2) --models $(GATE_COMBINATIONAL) \
	  --out $(1)/netlist_assigns.v
endef

# The x-start check observes only the checked output bits, so it runs on the netlist cut to their
# fan-in. The wrapper from xstart_ports.pl drives those bits alone, and opt_clean on the flattened
# wrapper keeps every cell, flop and macro with a path to one of them, through any number of flops
# and macros. A removed cell reaches no checked bit, so the cut netlist gives exactly the values of
# the whole one on every checked bit. select with %ci* was not used, because it follows whole
# wires (m_axi_o would bring in the write data) and walks the design once per level.
# GATE_CONE_MEMORY (KB) bounds the address space of each Yosys. The cut is kept until the netlist
# or its scripts change, because it takes about 15 minutes on the hfh netlist.
gate-cone: $(GATE_DIR)/cone/netlist.v

$(GATE_DIR)/cone/netlist.v: $(GATE_NETLIST) syn/gate_cone.tcl dv/gate/xstart_ports.pl \
  dv/gate/hfh_gate_rules.sv rtl/hfh_pkg.sv | gate-inputs
	@rm -rf $(GATE_DIR)/cone; mkdir -p $(GATE_DIR)/cone/modules
	@cp $(GATE_DIR)/rules/wrapper.v $(GATE_DIR)/cone/wrapper.v
	@awk -v dir=$(GATE_DIR)/cone/modules 'BEGIN { part = 0 } \
	  { print > sprintf("%s/%04d.v", dir, part) } \
	  /^endmodule/ { close(sprintf("%s/%04d.v", dir, part)); part++ }' $(GATE_NETLIST)
	@echo "gate cone $(GATE_UNIT): cutting $(GATE_NETLIST) to the fan-in of the checked outputs"
	@# read_verilog keeps the syntax tree of every module it reads, which for the hfh netlist took
	@# more than 7 GB before the flatten, so each module is converted to RTLIL by its own Yosys
	@for part in $(GATE_DIR)/cone/modules/*.v; do \
	  ( ulimit -v $(GATE_CONE_MEMORY); \
	    /usr/bin/time -a -o $(GATE_DIR)/cone/convert.time -f '%e %M' \
	    yosys -q -l $${part%.v}.log \
	    -p "read_verilog $$part; attrmap -remove src; write_rtlil $${part%.v}.il" \
	    > /dev/null 2>&1 ) || { tail -n 20 $${part%.v}.log; \
	    echo "gate cone $(GATE_UNIT): the conversion of $$part failed" >&2; exit 1; }; \
	  rm $$part; done
	@awk '{ wall += $$1; if ($$2 > peak) peak = $$2 } \
	  END { printf "gate cone: %d modules converted in %.0f s, at most %d KB each\n", NR, wall, peak }' \
	  $(GATE_DIR)/cone/convert.time
	@status=0; \
	( ulimit -v $(GATE_CONE_MEMORY); \
	  GATE_CONE_LIBERTY="$(GATE_LIBERTY)" GATE_CONE_MACROS="$(GATE_MACROS)" \
	  GATE_CONE_DIR=$(GATE_DIR)/cone GATE_CONE_TOP=$(GATE_UNIT) \
	  /usr/bin/time -v -o $(GATE_DIR)/cone/yosys.time \
	  timeout -k 10 $(GATE_BUILD_TIMEOUT) yosys -q -l $(GATE_DIR)/cone/yosys.log -c syn/gate_cone.tcl \
	  > /dev/null 2>&1 ) || status=$$?; \
	grep -E 'Elapsed|Maximum resident' $(GATE_DIR)/cone/yosys.time || true; \
	if [ $$status -ne 0 ] || [ ! -s $(GATE_DIR)/cone/netlist.v ]; then \
	  rm -f $(GATE_DIR)/cone/netlist.v; tail -n 20 $(GATE_DIR)/cone/yosys.log; \
	  echo "gate cone $(GATE_UNIT): FAILED with status $$status, see $(GATE_DIR)/cone/yosys.log" >&2; \
	  exit 1; fi
	@rm -rf $(GATE_DIR)/cone/modules

# every flop, RAM word and payload input starts at x in Icarus
gate-xstart: gate-inputs gate-cone
	@rm -rf $(GATE_DIR)/xstart; mkdir -p $(GATE_DIR)/xstart
	@echo "gate x-start $(GATE_UNIT) on $(GATE_DIR)/cone/netlist.v, cut from $(GATE_NETLIST)"
	@grep -E '^ +[0-9]+ cells$$' $(GATE_DIR)/cone/stat_full.txt $(GATE_DIR)/cone/stat_cone.txt
	@perl dv/gate/netlist_cells.pl $(GATE_DIR)/cone/netlist.v $(GATE_ICARUS_MODELS)
	$(call gate_rewrite,$(GATE_DIR)/xstart,$(GATE_DIR)/cone/netlist.v)
	@# the SEQ library's edge paths under ifnone give a "sorry", which leaves them untimed
	@ulimit -v $(GATE_XSTART_MEMORY); \
	/usr/bin/time -o $(GATE_DIR)/xstart/build.time -f '%e s wall, %M KB peak' \
	  iverilog -g2012 -o $(GATE_DIR)/xstart/tb.vvp -s tb_gate_xstart -I $(GATE_DIR)/rules \
	  dv/gate/tb_gate_xstart.v $(GATE_ICARUS_MODELS) $(GATE_DIR)/xstart/netlist_assigns.v \
	  > $(GATE_DIR)/xstart/build.log 2>&1 || { grep -v sorry $(GATE_DIR)/xstart/build.log; \
	  echo "gate x-start $(GATE_UNIT): the Icarus compile FAILED after $$(cat $(GATE_DIR)/xstart/build.time)" >&2; \
	  exit 1; }
	@echo "gate x-start: built in $$(cat $(GATE_DIR)/xstart/build.time)"
	@status=0; \
	/usr/bin/time -o $(GATE_DIR)/xstart/run.time -f '%e s wall, %M KB peak' \
	  timeout -k 10 $(GATE_RUN_TIMEOUT) vvp -n $(GATE_DIR)/xstart/tb.vvp \
	  < /dev/null > $(GATE_DIR)/xstart/run.log 2>&1 || status=$$?; \
	grep -v '^  \(in\|out\) ' $(GATE_DIR)/xstart/run.log; \
	echo "gate x-start: ran in $$(cat $(GATE_DIR)/xstart/run.time)"; \
	last=$$(grep -v '\$$finish called' $(GATE_DIR)/xstart/run.log | tail -n 1); \
	if [ $$status -ne 0 ] || [ "$$last" != "TEST PASSED" ]; then \
	  echo "gate x-start $(GATE_UNIT): FAILED, see $(GATE_DIR)/xstart/run.log" >&2; exit 1; fi

# build and run of tb_gate from the sources given
define gate_smoke
	@/usr/bin/time -o $(1)/build.time -f '%e s wall, %M KB peak' \
	  timeout -k 10 $(GATE_BUILD_TIMEOUT) $(VERILATE) -j $(JOBS) \
	  --top-module tb_gate -Mdir $(1) $(GATE_DEFINES) $(2) -f dv/gate/files.f > $(1)/build.log 2>&1 || { \
	  tail -n 30 $(1)/build.log; cat $(1)/build.time; \
	  echo "gate top_smoke: the build failed, see $(1)/build.log" >&2; exit 1; }
	@echo "gate top_smoke: built in $$(cat $(1)/build.time)"
	@status=0; \
	/usr/bin/time -o $(1)/run.time -f '%e s wall, %M KB peak' \
	  timeout -k 10 $(GATE_RUN_TIMEOUT) $(1)/Vtb_gate +test=top_smoke \
	  +verilator+seed+$(SEED) +verilator+rand+reset+2 +seed=$(SEED) < /dev/null \
	  > $(1)/run.log 2>&1 || status=$$?; \
	tail -n 12 $(1)/run.log; \
	echo "gate top_smoke: ran in $$(cat $(1)/run.time)"; \
	last=$$(grep -v '^- ' $(1)/run.log | tail -n 1 || true); \
	if [ $$status -ne 0 ] || [ "$$last" != "TEST PASSED" ]; then \
	  echo "gate top_smoke: FAILED, see $(1)/run.log" >&2; exit 1; fi
endef

# top_smoke of dv/top at the configuration of GATE_FILELIST, with the netlist in place of rtl/
gate-smoke: gate-inputs
	@if [ $(GATE_UNIT) != hfh ]; then \
	  echo "gate top_smoke: runs on the hfh netlist only, not on $(GATE_UNIT)" >&2; exit 1; fi
	@rm -rf $(GATE_DIR)/smoke; mkdir -p $(GATE_DIR)/smoke
	@echo "gate top_smoke on $(GATE_NETLIST) with$(GATE_DEFINES)"
	@sed 's/^module hfh(/module hfh_gate_netlist(/' $(GATE_NETLIST) > $(GATE_DIR)/smoke/netlist.v
	@[ "$$(grep -c '^module hfh_gate_netlist(' $(GATE_DIR)/smoke/netlist.v)" = 1 ] || { \
	  echo "gate top_smoke: no single module hfh in $(GATE_NETLIST)" >&2; exit 1; }
	@perl dv/gate/netlist_cells.pl $(GATE_DIR)/smoke/netlist.v $(GATE_VERILATOR_MODELS)
	$(call gate_rewrite,$(GATE_DIR)/smoke,$(GATE_DIR)/smoke/netlist.v)
	$(call gate_smoke,$(GATE_DIR)/smoke,$(GATE_VERILATOR_FLAGS) $(GATE_STDCELL)/dff.v \
	  dv/gate/asap7_seq_verilator.v $(GATE_MACROS) $(GATE_DIR)/smoke/netlist_assigns.v \
	  rtl/hfh_pkg.sv dv/gate/hfh_gate.sv)

# the same build of top_smoke from rtl/, which tells a fault of the netlist from one of the harness
gate-smoke-rtl:
	@rm -rf $(BUILD)/gate/rtl; mkdir -p $(BUILD)/gate/rtl
	@echo "gate top_smoke on rtl/ from $(GATE_FILELIST)"
	$(call gate_smoke,$(BUILD)/gate/rtl,-f $(GATE_FILELIST))
