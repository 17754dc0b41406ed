# Refactoring equivalence

# A unit whose RTL was restructured without a change of behaviour is proved
# equal to its RTL at an earlier revision. The checker takes only a netlist as
# its candidate, so the new RTL is synthesized alone and proved equal both to
# the old RTL and to the new one. The two proofs share the netlist, so
# together they show that the two versions of the RTL are equal.
#
# Submodules whose source is the same at both revisions may be kept as black
# boxes, so that the proof compares only the logic around them with their pins
# as free inputs and outputs. The rule refuses a box whose file differs.
#
#   make refactor-equivalence REFACTOR_TOP=lhj_bp_probe REFACTOR_REV=COMMIT
REFACTOR_TOP ?= lhj_bp_probe
REFACTOR_REV ?= HEAD
REFACTOR_FILELIST ?= $(BP_FILELIST)
REFACTOR_BUDGET_S ?= 1800
REFACTOR_DIR = build/refactor_eq/$(REFACTOR_TOP)
REFACTOR_SIDES := old new
REFACTOR_BOXES ?= lhj_bp_probe_store lhj_bp_probe_head lhj_bp_probe_hop lhj_bp_probe_hold
REFACTOR_BOX_FILES = $(foreach box,$(REFACTOR_BOXES),$(wildcard rtl/*/$(box).sv))

# References of both sides
# The old RTL is taken from the revision into a folder of its own, and its
# file list is pointed there.
REFACTOR_REF_CMD = gatesyn --no-guess ref --top $(REFACTOR_TOP) \
  --findings $(REFACTOR_DIR)/$(1)/in/findings.txt -o $(REFACTOR_DIR)/$(1)/in/ref.v \
  $(addprefix -D ,$(SYNTH_DEFINES)) $(addprefix --blackbox ,$(REFACTOR_BOXES)) \
  $(if $(REFACTOR_BOXES),--boxes-by-parameters)

# Equivalence job, as for the unit proofs, with the registers compared one to
# one, because a pure refactoring keeps every register
REFACTOR_JOB = printf '%s\n' \
  "input_paths:" \
  "  - ['in/ref.v'$(if $(REFACTOR_BOXES),$(PNR_COMMA) 'in/ref.v.boxes')]" \
  "  - ['in/netlist.v'$(if $(REFACTOR_BOXES),$(PNR_COMMA) 'in/ref.v.boxes')]" \
  "verilog_design1_top: '$(REFACTOR_TOP)'" \
  "verilog_design2_top: '$(REFACTOR_TOP)'" \
  "liberty_files: [$(subst ' ','$(PNR_COMMA) ',$(patsubst %,'%',$(SYNTH_CELL_LIBS)))]" \
  "mode: replace" \
  "golden_x: free" \
  "coarse_cells: true" \
  "clock: ['clk_i']" \
  "hints: ['in/stages']" \
  "report_json: 'report.json'" \
  "budget_wall_s: $(REFACTOR_BUDGET_S)" \
  "threads: $(JOBS)"

.PHONY: refactor-equivalence refactor-synth $(addprefix refactor-proof-,$(REFACTOR_SIDES))

# Synthesize the new RTL, then prove it against both sides
refactor-equivalence:
	@echo "refactor-equivalence: $(REFACTOR_TOP) against revision $(REFACTOR_REV)"
	@mkdir -p $(dir $(REFACTOR_DIR))
	@$(MAKE) refactor-synth > $(REFACTOR_DIR).synth.log 2>&1 || { tail -20 $(REFACTOR_DIR).synth.log >&2; exit 1; }
	@status=0; \
	for side in $(REFACTOR_SIDES); do $(MAKE) refactor-proof-$$side || status=1; done; \
	cat $(REFACTOR_DIR)/*/result.txt; \
	exit $$status

refactor-synth:
	@rm -rf $(REFACTOR_DIR)
	@mkdir -p $(REFACTOR_DIR)
	@if [ $(words $(REFACTOR_BOX_FILES)) -ne $(words $(REFACTOR_BOXES)) ]; then \
	  echo "refactor-equivalence: a box has no file of its own name in rtl/" >&2; exit 1; fi
	@$(if $(REFACTOR_BOX_FILES),git diff --quiet $(REFACTOR_REV) -- $(REFACTOR_BOX_FILES) || { \
	  echo "refactor-equivalence: a box differs from revision $(REFACTOR_REV)" >&2; exit 1; },true)
	@echo "refactor-equivalence: synthesizing $(REFACTOR_TOP) alone"
	@$(MAKE) synth-netlist-contiguous TOP=$(REFACTOR_TOP) FILELIST=$(REFACTOR_FILELIST) \
	  SYNTH_DIR=$(REFACTOR_DIR)/synth SYNTH_SDC=$(UNIT_EQ_SDC) SYNTH_PARAMETERS= \
	  SYNTH_BLACKBOXES='$(REFACTOR_BOXES)'

# Write the reference of one side and prove the netlist equal to it
# Only exit code 0 is a pass, because a fault can also end without an answer.
$(addprefix refactor-proof-,$(REFACTOR_SIDES)): refactor-proof-%:
	@rm -rf $(REFACTOR_DIR)/$*
	@mkdir -p $(REFACTOR_DIR)/$*/in
	@if [ $* = old ]; then \
	  rm -rf $(REFACTOR_DIR)/rev && mkdir -p $(REFACTOR_DIR)/rev && git archive $(REFACTOR_REV) rtl | tar -x -C $(REFACTOR_DIR)/rev && \
	  sed 's#^\(+incdir+\)\?rtl/#\1$(REFACTOR_DIR)/rev/rtl/#' $(REFACTOR_DIR)/rev/$(REFACTOR_FILELIST) \
	    > $(REFACTOR_DIR)/rev/files.f; \
	fi
	@echo "refactor-equivalence: writing the $* reference of $(REFACTOR_TOP)"
	$(call REFACTOR_REF_CMD,$*) -f $(if $(filter old,$*),$(REFACTOR_DIR)/rev/files.f,$(REFACTOR_FILELIST)) \
	  > $(REFACTOR_DIR)/$*/ref.log 2>&1 || { tail -20 $(REFACTOR_DIR)/$*/ref.log >&2; exit 1; }
	@cp $(REFACTOR_DIR)/synth/$(REFACTOR_TOP).v $(REFACTOR_DIR)/$*/in/netlist.v
	@cp -r $(REFACTOR_DIR)/synth/stages $(REFACTOR_DIR)/$*/in/stages
	@$(REFACTOR_JOB) > $(REFACTOR_DIR)/$*/job.yaml
	@echo "refactor-equivalence: proving the netlist against the $* RTL, budget $(REFACTOR_BUDGET_S) s"
	@start=$$(date +%s); \
	code=0; ( cd $(REFACTOR_DIR)/$* && timeout $$(( $(REFACTOR_BUDGET_S) + 600 )) \
	  eqcheck --config job.yaml > eq.log 2>&1 ) || code=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	case $$code in 0) verdict=proved ;; 1) verdict="not proved, not equivalent" ;; \
	  2) verdict="not proved, no answer" ;; 124) verdict="not proved, stopped by the guard" ;; \
	  *) verdict="not proved, checker error" ;; esac; \
	printf '%-16s %-4s %-12s %5s %7s  %s\n' $(REFACTOR_TOP) $* $(REFACTOR_REV) $$code $$seconds "$$verdict" \
	  | tee $(REFACTOR_DIR)/$*/result.txt; \
	tail -5 $(REFACTOR_DIR)/$*/eq.log; \
	exit $$code
