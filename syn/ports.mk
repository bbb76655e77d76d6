# PORT BUDGET CHECK
# Both builds are elaborated with the hierarchy kept, each module is cleaned up on its own
# (hold muxes folded into the flops) and the block is then flattened, so that every cell
# keeps the instance path of the unit it belongs to. The RAM macros are black boxes. The
# designs are the parts of every SYN_PARTS_<unit> and the runs of PNR_RUNS.
PORT_CHECK_DIR = $(abspath $(BUILD))/port_check
PORT_BUDGET    = syn/port_budget.tcl

port_check_yosys = read_verilog -lib syn/fakeram_models.v; \
  read_slang -D CIT_FAKERAM --keep-hierarchy --top cit_top -f $(FLIST_$(1)); \
  hierarchy -top cit_top; proc; opt_expr; opt_clean; opt_dff; opt_clean; \
  tee -q -o $(PORT_CHECK_DIR)/$(1)_inputs.txt select -list i:*; \
  tee -q -o $(PORT_CHECK_DIR)/$(1)_outputs.txt select -list o:*; \
  flatten; write_json $(PORT_CHECK_DIR)/$(1).json

PORT_CHECK_NETLISTS = $(foreach build,$(BUILDS),$(PORT_CHECK_DIR)/$(build).json)
PORT_CHECK_SOURCES  = $(sort $(foreach build,$(BUILDS),$(FLIST_$(build)) $(filter %.sv,$(shell cat $(FLIST_$(build)))))) \
                      syn/fakeram_models.v syn/ports.mk

PORT_CHECK = $(PYTHON) syn/port_check.py --report $(PORT_CHECK_DIR)/ports.tsv \
  $(foreach build,$(BUILDS),--build $(build) $(PORT_CHECK_DIR)/$(build).json \
    $(PORT_CHECK_DIR)/$(build)_inputs.txt $(PORT_CHECK_DIR)/$(build)_outputs.txt) \
  $(foreach parts,$(filter-out SYN_PARTS_DIR,$(filter SYN_PARTS_%,$(.VARIABLES))),--parts "$(parts:SYN_PARTS_%=%)=$($(parts))") \
  --layout $(PNR_RUNS)

.PHONY: port-check port-budget

# The two builds run side by side, and the netlists are kept only if both Yosys runs pass.
$(PORT_CHECK_NETLISTS) &: $(PORT_CHECK_SOURCES)
	@mkdir -p $(PORT_CHECK_DIR)
	rm -f $(foreach build,$(BUILDS),$(PORT_CHECK_DIR)/$(build).json $(PORT_CHECK_DIR)/$(build)_*.txt)
	@pids=; status=0; \
	$(foreach build,$(BUILDS),$(YOSYS) -q -l $(PORT_CHECK_DIR)/$(build).log \
	  -p '$(call port_check_yosys,$(build))' > /dev/null & pids="$$pids $$!"; ) \
	for pid in $$pids; do wait $$pid || status=1; done; \
	if [ $$status -ne 0 ]; then grep -h ERROR $(PORT_CHECK_DIR)/*.log; rm -f $(PORT_CHECK_NETLISTS); exit 1; fi

port-check: $(PORT_CHECK_NETLISTS)
	$(PORT_CHECK) --budget $(PORT_BUDGET)

# Writes the table from the same analysis and then checks it.
port-budget: $(PORT_CHECK_NETLISTS)
	$(PORT_CHECK) --write-budget $(PORT_BUDGET)
