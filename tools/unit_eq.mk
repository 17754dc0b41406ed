# Unit equivalence

# Each unit is synthesized alone by the project's synthesis rule and script,
# at the shipped size, and proved equal to a reference written from its own
# RTL. The whole block is too large for one proof within its budget. A unit
# whose RTL differs by build is proved once for each build.
UNIT_EQ_DIR := build/unit_eq
UNIT_EQ_SDC := syn/lhj_unit.sdc
UNIT_EQ_BUDGET_S ?= 900
UNIT_EQ_LONG_BUDGET_S ?= 1800
UNIT_EQ_PARALLEL ?= 2
UNIT_EQ_SIZE := PARTITION_BITS_MAX=12
UNIT_EQ_CONTIGUOUS := BUILD=lhj_pkg::$(BUILD_NAME_contiguous) $(UNIT_EQ_SIZE)
UNIT_EQ_PAGED := BUILD=lhj_pkg::$(BUILD_NAME_paged) $(UNIT_EQ_SIZE)

# Proofs, largest unit first
UNIT_EQ_UNITS := fill hash hist-paged flush ctrl-paged ctrl-contiguous hist-contiguous rd meta-paged \
  meta-contiguous

# Top module, parameters and build of each proof
UNIT_EQ_TOP_fill := lhj_fill
UNIT_EQ_PARAMETERS_fill := $(UNIT_EQ_SIZE)
UNIT_EQ_BUILD_fill := both
UNIT_EQ_BUDGET_S_fill = $(UNIT_EQ_LONG_BUDGET_S)

UNIT_EQ_TOP_hist-paged := lhj_hist
UNIT_EQ_PARAMETERS_hist-paged := $(UNIT_EQ_PAGED)
UNIT_EQ_BUILD_hist-paged := paged
UNIT_EQ_BUDGET_S_hist-paged = $(UNIT_EQ_LONG_BUDGET_S)

UNIT_EQ_TOP_hist-contiguous := lhj_hist
UNIT_EQ_PARAMETERS_hist-contiguous := $(UNIT_EQ_CONTIGUOUS)
UNIT_EQ_BUILD_hist-contiguous := contiguous

UNIT_EQ_TOP_flush := lhj_flush
UNIT_EQ_PARAMETERS_flush :=
UNIT_EQ_BUILD_flush := both

UNIT_EQ_TOP_rd := lhj_rd
UNIT_EQ_PARAMETERS_rd :=
UNIT_EQ_BUILD_rd := both

UNIT_EQ_TOP_ctrl-paged := lhj_ctrl
UNIT_EQ_PARAMETERS_ctrl-paged := $(UNIT_EQ_PAGED)
UNIT_EQ_BUILD_ctrl-paged := paged

UNIT_EQ_TOP_ctrl-contiguous := lhj_ctrl
UNIT_EQ_PARAMETERS_ctrl-contiguous := $(UNIT_EQ_CONTIGUOUS)
UNIT_EQ_BUILD_ctrl-contiguous := contiguous

UNIT_EQ_TOP_meta-paged := lhj_meta_page
UNIT_EQ_PARAMETERS_meta-paged :=
UNIT_EQ_BUILD_meta-paged := paged

UNIT_EQ_TOP_hash := lhj_hash
UNIT_EQ_PARAMETERS_hash :=
UNIT_EQ_BUILD_hash := both

UNIT_EQ_TOP_meta-contiguous := lhj_meta
UNIT_EQ_PARAMETERS_meta-contiguous :=
UNIT_EQ_BUILD_meta-contiguous := contiguous

UNIT_EQ_TARGETS := $(addprefix unit-equivalence-,$(UNIT_EQ_UNITS))
UNIT_EQ_SYNTH_TARGETS := $(addprefix unit-synth-,$(UNIT_EQ_UNITS))
UNIT_EQ_PROOF_TARGETS := $(addprefix unit-proof-,$(UNIT_EQ_UNITS))

.PHONY: unit-equivalence unit-equivalence-table $(UNIT_EQ_TARGETS) $(UNIT_EQ_SYNTH_TARGETS) \
  $(UNIT_EQ_PROOF_TARGETS)

# Wall budget of each proof
# The paged hist proof is slow for its size, because of its 98 macros, so it
# gets the longer budget, as fill does.
UNIT_EQ_BUDGET = $(or $(UNIT_EQ_BUDGET_S_$*),$(UNIT_EQ_BUDGET_S))

# Reference
# The reference is written from the unit's RTL with the same defines and
# parameters as its synthesis, and the macros as black boxes, so that the
# checker compares them at their pins.
UNIT_EQ_REF_CMD = gatesyn --no-guess ref --top $(UNIT_EQ_TOP_$*) $(addprefix --blackbox ,$(SYNTH_MACROS)) \
  --findings $(UNIT_EQ_DIR)/$*/eq/in/findings.txt -o $(UNIT_EQ_DIR)/$*/eq/in/ref.v \
  $(addprefix -D ,$(SYNTH_DEFINES)) $(addprefix -G ,$(UNIT_EQ_PARAMETERS_$*)) -f $(FILELIST) $(SYNTH_MODELS)

# Equivalence job
# The job follows the one of the layout flow. The checker refuses inputs in
# its own folder, so they lie one folder below, and the macros are read from
# their Liberty files, which have no function. Only exit code 0 is a pass,
# because a fault can also end without an answer (exit code 2).
UNIT_EQ_JOB = $(call EQ_JOB,,$(UNIT_EQ_TOP_$*),$(UNIT_EQ_BUDGET))

# The guard ends a checker that overruns its own budget by far, which is then
# a failure like any other.
UNIT_EQ_GUARD_S = $$(( $(UNIT_EQ_BUDGET) + 600 ))
UNIT_EQ_CMD = cd $(UNIT_EQ_DIR)/$*/eq && timeout $(UNIT_EQ_GUARD_S) eqcheck --config job.yaml > eq.log 2>&1

# Run every proof, a few at a time, then print the table
# A proof that fails does not stop the others, and the table reads the result
# of each one, so a proof with no result line fails the target.
unit-equivalence:
	@status=0; \
	$(MAKE) -k -j $(UNIT_EQ_PARALLEL) $(UNIT_EQ_TARGETS) || status=1; \
	$(MAKE) unit-equivalence-table || status=1; \
	exit $$status

unit-equivalence-table:
	@echo "unit-equivalence: results in $(UNIT_EQ_DIR)"
	@printf '%-18s %-11s %-14s %9s %5s %7s  %s\n' proof build top cells exit seconds result
	@status=0; \
	for name in $(UNIT_EQ_UNITS); do \
	  if [ -s $(UNIT_EQ_DIR)/$$name/result.txt ]; then cat $(UNIT_EQ_DIR)/$$name/result.txt; \
	  else printf '%-18s %s\n' $$name "no result"; status=1; fi; \
	  grep -q ' proved$$' $(UNIT_EQ_DIR)/$$name/result.txt 2>/dev/null || status=1; \
	done; \
	exit $$status

# Synthesize one unit, then prove it
$(UNIT_EQ_TARGETS): unit-equivalence-%:
	@mkdir -p $(UNIT_EQ_DIR)/$*
	@rm -f $(UNIT_EQ_DIR)/$*/result.txt
	@echo "unit-equivalence: synthesizing $(UNIT_EQ_TOP_$*) for the $* proof"
	@start=$$(date +%s); \
	if ! $(MAKE) unit-synth-$* > $(UNIT_EQ_DIR)/$*/synth.log 2>&1; then \
	  tail -20 $(UNIT_EQ_DIR)/$*/synth.log >&2; \
	  printf '%-18s %-11s %-14s %9s %5s %7s  %s\n' $* $(UNIT_EQ_BUILD_$*) $(UNIT_EQ_TOP_$*) - - \
	    $$(( $$(date +%s) - start )) "synthesis failed" > $(UNIT_EQ_DIR)/$*/result.txt; \
	  exit 1; \
	fi
	@echo "unit-equivalence: $(UNIT_EQ_TOP_$*) synthesized, $$(grep '^cells' $(UNIT_EQ_DIR)/$*/synth/summary.txt)"
	@$(MAKE) unit-proof-$*

# Synthesize with the project's rule, in a folder of the unit's own
# The rule of either build serves, because the folder, top and parameters
# are all given here.
$(UNIT_EQ_SYNTH_TARGETS): unit-synth-%:
	@rm -rf $(UNIT_EQ_DIR)/$*/synth
	@$(MAKE) synth-netlist-contiguous TOP=$(UNIT_EQ_TOP_$*) SYNTH_DIR=$(UNIT_EQ_DIR)/$*/synth \
	  SYNTH_SDC=$(UNIT_EQ_SDC) SYNTH_PARAMETERS='$(UNIT_EQ_PARAMETERS_$*)'

# Write the reference and the job, then prove
# The result line gives the cells of the synthesized unit, the checker's exit
# code, its wall time and the verdict.
$(UNIT_EQ_PROOF_TARGETS): unit-proof-%:
	@rm -rf $(UNIT_EQ_DIR)/$*/eq
	@mkdir -p $(UNIT_EQ_DIR)/$*/eq/in
	@echo "unit-equivalence: writing the reference of $(UNIT_EQ_TOP_$*) for the $* proof"
	$(UNIT_EQ_REF_CMD) > $(UNIT_EQ_DIR)/$*/eq/ref.log 2>&1 || { tail -20 $(UNIT_EQ_DIR)/$*/eq/ref.log >&2; exit 1; }
	@cp $(UNIT_EQ_DIR)/$*/synth/$(UNIT_EQ_TOP_$*).v $(UNIT_EQ_DIR)/$*/eq/in/netlist.v
	@cp -r $(UNIT_EQ_DIR)/$*/synth/stages $(UNIT_EQ_DIR)/$*/eq/in/stages
	@$(UNIT_EQ_JOB) > $(UNIT_EQ_DIR)/$*/eq/job.yaml
	@echo "unit-equivalence: proving $(UNIT_EQ_TOP_$*) for the $* proof, budget $(UNIT_EQ_BUDGET) s"
	@cells=$$(awk '/^cells, macros included/ { print $$NF }' $(UNIT_EQ_DIR)/$*/synth/summary.txt); \
	start=$$(date +%s); \
	code=0; ( $(UNIT_EQ_CMD) ) || code=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	case $$code in 0) verdict=proved ;; 1) verdict="not proved, not equivalent" ;; \
	  2) verdict="not proved, no answer" ;; 124) verdict="not proved, stopped by the guard" ;; \
	  *) verdict="not proved, checker error" ;; esac; \
	printf '%-18s %-11s %-14s %9s %5s %7s  %s\n' $* $(UNIT_EQ_BUILD_$*) $(UNIT_EQ_TOP_$*) "$${cells:--}" $$code \
	  $$seconds "$$verdict" | tee $(UNIT_EQ_DIR)/$*/result.txt; \
	tail -5 $(UNIT_EQ_DIR)/$*/eq/eq.log; \
	exit $$code

# Routed equivalence, unit by unit
# The layout keeps every unit of lhj_top as a module with the ports of its
# text. Each unit is cut out of the routed netlist and proved equal to a
# reference written from the RTL of this checkout, and the top level is proved
# with the units as black boxes, compared at their pins. PNR_UNIT_EQ_NETLIST
# set to synth proves the synthesized netlist instead, into a folder of its
# own.
PNR_UNIT_EQ_NETLIST ?= routed
PNR_UNIT_EQ_FOLDER_routed := unit_eq
PNR_UNIT_EQ_FOLDER_synth := unit_eq_synth
PNR_UNIT_EQ_SOURCE_routed = $(PNR_DIR)/$(1)/flow/results/asap7/$(PNR_TOP_$(1))/base/6_final.v
PNR_UNIT_EQ_SOURCE_synth = $(PNR_DIR)/$(1)/synth/$(PNR_TOP_$(1)).v
PNR_UNIT_EQ_DIR = $(PNR_DIR)/$(1)/$(PNR_UNIT_EQ_FOLDER_$(PNR_UNIT_EQ_NETLIST))
PNR_UNIT_EQ_CUT := $(PYTHON) pnr/netlist_units.py

# Units of each layout build, as proof:instance:module, largest first
# Each proof's name is also its field in the budget and parameter names below.
PNR_UNIT_EQ_TABLE_PARTITIONER = fill:u_fill:lhj_fill hist:u_hist:lhj_hist hash:u_hash:lhj_hash \
  flush:u_flush:lhj_flush ctrl:u_ctrl:lhj_ctrl rd:u_rd:lhj_rd
PNR_UNIT_EQ_TABLE_contiguous = $(PNR_UNIT_EQ_TABLE_PARTITIONER) meta:gen_contiguous_meta.u_meta:lhj_meta
PNR_UNIT_EQ_TABLE_paged = $(PNR_UNIT_EQ_TABLE_PARTITIONER) meta:gen_paged_meta.u_meta:lhj_meta_page
PNR_UNIT_EQ_TABLE_bp = probe:u_probe:lhj_bp_probe table:u_table:lhj_bp_table build:u_build:lhj_bp_build \
  emit:u_emit:lhj_bp_emit wr:u_wr:lhj_bp_wr rd:u_rd:lhj_bp_rd hash:u_hash:lhj_hash ctrl:u_ctrl:lhj_bp_ctrl

# Fields of one proof of one build
PNR_UNIT_EQ_FIELD = $(word $(3),$(subst :, ,$(filter $(2):%,$(PNR_UNIT_EQ_TABLE_$(1)))))
PNR_UNIT_EQ_UNITS = $(foreach entry,$(PNR_UNIT_EQ_TABLE_$(1)),$(word 1,$(subst :, ,$(entry))))
PNR_UNIT_EQ_PROOFS = top $(call PNR_UNIT_EQ_UNITS,$(1))
PNR_UNIT_EQ_INSTANCE = $(call PNR_UNIT_EQ_FIELD,$(1),$(2),2)
PNR_UNIT_EQ_MODULE = $(if $(filter top,$(2)),$(PNR_TOP_$(1)),$(call PNR_UNIT_EQ_FIELD,$(1),$(2),3))
PNR_UNIT_EQ_BOXES = $(foreach entry,$(PNR_UNIT_EQ_TABLE_$(1)),$(word 3,$(subst :, ,$(entry))))

# Parameters of each proof, where the top of the build gives its unit any
PNR_UNIT_EQ_BUILD_PARAMETERS = BUILD=lhj_pkg::$(BUILD_NAME_$(1)) PARTITION_BITS_MAX=$(PNR_PARTITION_BITS_MAX)
$(foreach build,$(BUILDS),$(eval PNR_UNIT_EQ_PARAMETERS_$(build)_top = $$(call PNR_UNIT_EQ_BUILD_PARAMETERS,$(build))))
$(foreach build,$(BUILDS),$(eval PNR_UNIT_EQ_PARAMETERS_$(build)_ctrl = $$(call PNR_UNIT_EQ_BUILD_PARAMETERS,$(build))))
$(foreach build,$(BUILDS),$(eval PNR_UNIT_EQ_PARAMETERS_$(build)_hist = $$(call PNR_UNIT_EQ_BUILD_PARAMETERS,$(build))))
$(foreach build,$(BUILDS),$(eval PNR_UNIT_EQ_PARAMETERS_$(build)_fill = PARTITION_BITS_MAX=$$(PNR_PARTITION_BITS_MAX)))
PNR_UNIT_EQ_PARAMETERS_bp_ctrl = TABLE_NUMBERS=2**lhj_bp_pkg::TABLE_NUMBER_W-1
PNR_UNIT_EQ_PARAMETERS_bp_hash = BITS_W=lhj_bp_pkg::BUCKET_W out_t=lhj_bp_pkg::bucket_beat_t

# Wall budget of each proof
$(foreach build,$(BUILDS),$(eval PNR_UNIT_EQ_BUDGET_S_$(build)_fill = $$(UNIT_EQ_LONG_BUDGET_S)))
$(foreach build,$(BUILDS),$(eval PNR_UNIT_EQ_BUDGET_S_$(build)_hist = $$(UNIT_EQ_LONG_BUDGET_S)))
# The engine's probe unit, four times the size of any other, gets the longer
# budget.
PNR_UNIT_EQ_BUDGET_S_bp_probe = $(UNIT_EQ_LONG_BUDGET_S)
PNR_UNIT_EQ_BUDGET = $(or $(PNR_UNIT_EQ_BUDGET_S_$(1)_$(2)),$(UNIT_EQ_BUDGET_S))

# Reference of one proof, from the RTL of the checkout
# Build, proof and folder are the three arguments. The units are black boxes
# of the top's reference, and the macros of every reference. A top that is
# elaborated first has its reference written from the elaborated text.
PNR_UNIT_EQ_REF_CMD = gatesyn --no-guess ref --top $(call PNR_UNIT_EQ_MODULE,$(1),$(2)) \
  $(addprefix --blackbox ,$(PNR_MACROS_$(1)) $(if $(filter top,$(2)),$(call PNR_UNIT_EQ_BOXES,$(1)))) \
  --findings $(3)/eq/in/findings.txt -o $(3)/eq/in/ref.v \
  $(if $(call PNR_UNIT_EQ_ELABORATED,$(1),$(2)),$(3)/elab.sv,$(addprefix -D ,$(SYNTH_DEFINES)) \
    $(foreach parameter,$(PNR_UNIT_EQ_PARAMETERS_$(1)_$(2)),-G '$(parameter)') -f $(PNR_FILELIST_$(1))) \
  $(SYNTH_MODELS)

# Elaborated top
# The reference writer refuses a black box that takes a type parameter
# (SV-037), and the engine's top gives one to lhj_hash. The engine is
# therefore elaborated first with its hierarchy kept, which writes each unit
# at the parameters of the top as a module without parameters, and the top's
# reference is written from that text with the units as boxes. Note that the
# reference writer gives a choice between the branches of an if chain an
# unknown value for the case that no branch is taken, which the elaborated
# text does not hold. The engine's top level has no such chain, so its proof
# loses nothing by this.
PNR_UNIT_EQ_ELABORATE_bp = yes
PNR_UNIT_EQ_ELABORATED = $(and $(filter top,$(2)),$(PNR_UNIT_EQ_ELABORATE_$(1)))
PNR_UNIT_EQ_ELAB_CMD = gatesyn --no-guess elab --top $(PNR_TOP_$(1)) --keep-hier \
  $(addprefix --blackbox ,$(PNR_MACROS_$(1))) -o $(2)/elab.sv $(addprefix -D ,$(SYNTH_DEFINES)) \
  $(foreach parameter,$(PNR_UNIT_EQ_PARAMETERS_$(1)_top),-G '$(parameter)') -f $(PNR_FILELIST_$(1)) $(SYNTH_MODELS)

# Netlist of one proof, cut out of the build's netlist
# The layout gives the loads of a constant their own tie cells, and leaves a
# net without a source where its only loads are unit inputs that the unit
# never reads. The cutter leaves such inputs out of the top's netlist and
# lists them, after it has checked that the unit reads none of them, and they
# are then taken off the top's reference and boxes too.
PNR_UNIT_EQ_CUT_CMD = $(PNR_UNIT_EQ_CUT) $(call PNR_UNIT_EQ_SOURCE_$(PNR_UNIT_EQ_NETLIST),$(1)) --top $(PNR_TOP_$(1)) \
  $(if $(filter top,$(2)),--dropped $(3)/dropped.txt --boxes $(foreach unit,$(call PNR_UNIT_EQ_UNITS,$(1)),\
    $(call PNR_UNIT_EQ_INSTANCE,$(1),$(unit))=$(call PNR_UNIT_EQ_MODULE,$(1),$(unit))),\
    --unit $(call PNR_UNIT_EQ_INSTANCE,$(1),$(2)) --name $(call PNR_UNIT_EQ_MODULE,$(1),$(2))) \
  -o $(3)/eq/in/netlist.v

# Equivalence job of one proof
# The job is the one of the unit proofs. The top reads the ports of the unit
# boxes from the reference's boxes file. The checker takes clock and reset
# pins only of library boxes, so the pins of a unit box are compared as data.
PNR_UNIT_EQ_BOX_FILE = $(if $(filter top,$(2)),$(PNR_COMMA) 'in/ref.v.boxes')
PNR_UNIT_EQ_JOB = $(call EQ_JOB,$(PNR_UNIT_EQ_BOX_FILE),$(call PNR_UNIT_EQ_MODULE,$(1),$(2)),$(call PNR_UNIT_EQ_BUDGET,$(1),$(2)),$(PNR_MACROS_$(1)))

PNR_UNIT_EQ_GUARD_S = $$(( $(call PNR_UNIT_EQ_BUDGET,$(1),$(2)) + 600 ))

# Prove every unit and the top of one build, a few at a time, then print the
# table
PNR_UNIT_EQ_TARGETS := $(addprefix pnr-unit-equivalence-,$(PNR_BUILDS))
PNR_UNIT_EQ_TABLE_TARGETS := $(addprefix pnr-unit-equivalence-table-,$(PNR_BUILDS))
.PHONY: $(PNR_UNIT_EQ_TARGETS) $(PNR_UNIT_EQ_TABLE_TARGETS)

$(PNR_UNIT_EQ_TARGETS): pnr-unit-equivalence-%:
	@status=0; \
	$(MAKE) -k -j $(UNIT_EQ_PARALLEL) $(addprefix pnr-unit-proof-$*-,$(call PNR_UNIT_EQ_PROOFS,$*)) || status=1; \
	$(MAKE) pnr-unit-equivalence-table-$* || status=1; \
	exit $$status

$(PNR_UNIT_EQ_TABLE_TARGETS): pnr-unit-equivalence-table-%:
	@echo "pnr: $* build, $(PNR_UNIT_EQ_NETLIST) netlist, results in $(call PNR_UNIT_EQ_DIR,$*)"
	@printf '%-8s %-14s %9s %5s %7s  %s\n' proof module cells exit seconds result
	@status=0; \
	for name in $(call PNR_UNIT_EQ_PROOFS,$*); do \
	  result=$(call PNR_UNIT_EQ_DIR,$*)/$$name/result.txt; \
	  if [ -s $$result ]; then cat $$result; else printf '%-8s %s\n' $$name "no result"; status=1; fi; \
	  grep -q ' proved$$' $$result 2>/dev/null || status=1; \
	done; \
	exit $$status

# One proof of one build
# The stem names the build and the proof. The result line gives the cells of
# the cut netlist, the checker's exit code, its wall time and the verdict.
# Only exit code 0 is proved.
PNR_UNIT_EQ_PROOF_TARGETS := $(foreach build,$(PNR_BUILDS),$(addprefix pnr-unit-proof-$(build)-,$(call PNR_UNIT_EQ_PROOFS,$(build))))
.PHONY: $(PNR_UNIT_EQ_PROOF_TARGETS)
PNR_UNIT_EQ_STEM_BUILD = $(word 1,$(subst -, ,$*))
PNR_UNIT_EQ_STEM_PROOF = $(word 2,$(subst -, ,$*))
PNR_UNIT_EQ_STEM_DIR = $(call PNR_UNIT_EQ_DIR,$(PNR_UNIT_EQ_STEM_BUILD))/$(PNR_UNIT_EQ_STEM_PROOF)

$(PNR_UNIT_EQ_PROOF_TARGETS): pnr-unit-proof-%:
	@$(call PNR_UNIT_EQ_PROOF,$(PNR_UNIT_EQ_STEM_BUILD),$(PNR_UNIT_EQ_STEM_PROOF),$(PNR_UNIT_EQ_STEM_DIR))

PNR_UNIT_EQ_PROOF = \
	rm -rf $(3) && mkdir -p $(3)/eq/in; \
	echo "pnr: $(1) build, $(2) proof, writing the reference of $(call PNR_UNIT_EQ_MODULE,$(1),$(2))"; \
	$(call PNR_UNIT_EQ_CUT_CMD,$(1),$(2),$(3)) > $(3)/cut.log 2>&1 || { cat $(3)/cut.log >&2; exit 1; }; \
	cat $(3)/cut.log; \
	$(if $(call PNR_UNIT_EQ_ELABORATED,$(1),$(2)),$(call PNR_UNIT_EQ_ELAB_CMD,$(1),$(3)) > $(3)/elab.log 2>&1 \
	  || { tail -20 $(3)/elab.log >&2; exit 1; };) \
	$(call PNR_UNIT_EQ_REF_CMD,$(1),$(2),$(3)) > $(3)/ref.log 2>&1 || { tail -20 $(3)/ref.log >&2; exit 1; }; \
	$(if $(filter top,$(2)),$(PNR_UNIT_EQ_CUT) --top $(PNR_TOP_$(1)) --dropped $(3)/dropped.txt --reference $(3)/eq/in/ref.v \
	  | tee -a $(3)/cut.log;) \
	cp -r $(PNR_DIR)/$(1)/synth/stages $(3)/eq/in/stages; \
	$(call PNR_UNIT_EQ_JOB,$(1),$(2)) > $(3)/eq/job.yaml; \
	echo "pnr: $(1) build, $(2) proof, budget $(call PNR_UNIT_EQ_BUDGET,$(1),$(2)) s"; \
	cells=$$(awk '/ cells$$/ { print $$(NF - 1) }' $(3)/cut.log); \
	start=$$(date +%s); \
	code=0; ( cd $(3)/eq && timeout $(call PNR_UNIT_EQ_GUARD_S,$(1),$(2)) eqcheck --config job.yaml > eq.log 2>&1 ) \
	  || code=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	case $$code in 0) verdict=proved ;; 1) verdict="not proved, not equivalent" ;; \
	  2) verdict="not proved, no answer" ;; 124) verdict="not proved, stopped by the guard" ;; \
	  *) verdict="not proved, checker error" ;; esac; \
	printf '%-8s %-14s %9s %5s %7s  %s\n' $(2) $(call PNR_UNIT_EQ_MODULE,$(1),$(2)) "$${cells:--}" $$code \
	  $$seconds "$$verdict" | tee $(3)/result.txt; \
	tail -5 $(3)/eq/eq.log; \
	exit $$code
