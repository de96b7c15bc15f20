TOP      := mdr_rast
FILELIST := rtl/mdr_rast.f
BUILD    := build
KNOWN    := doc/known_issues.rst
START_SEED ?= 5

include tools/tools.mk

# Unit testbenches in dv/unit, each with its test top and test module
UNITS := cmd_proc mem_arb prim_asm setup_route line_setup recip tri_setup interp_persp binner ahead_queue \
  tile_sched tile_buf raster interp color depth raster_hiz
TB_raster := mdr_raster

# Top-level test modules in dv/tests
TOP_TESTS := \
  test_rast_tri \
  test_rast_prim \
  test_rast_flow \
  test_rast_sys \
  test_rast_order \
  test_rast_feat \
  test_rast_phase \
  test_rast_persp \
  test_rast_mix \
  test_rast_sig \
  test_rast_sig_fault \
  test_rast_regs \
  test_rast_hiz \
  test_rast_hiz_edge \
  test_rast_pass

.PHONY: all lint elab test test-model test-units test-top coverage formal mutants synth pnr gate clean

all: lint elab test

# LINT
# slang stops on every warning except the groups waived here
SLANG_WAIVE := -Wno-sign-conversion           # implicit conversion, widths checked by Verilator
SLANG_WAIVE += -Wno-sign-compare              # implicit conversion, widths checked by Verilator
SLANG_WAIVE += -Wno-arith-op-mismatch         # implicit conversion, widths checked by Verilator
SLANG_WAIVE += -Wno-packed-array-conv         # equal widths, checked by Verilator
SLANG_WAIVE += -Wno-case-type                 # enum items against a plain vector
SLANG_WAIVE += -Wno-case-redundant-default    # a unique case keeps a default for synthesis
SLANG_WAIVE += -Wno-useless-cast              # casts that spell out a width or sign
SLANG_WAIVE += -Wno-unused-but-set-variable   # unused_* sinks, signals the testbench reads
SLANG_WAIVE += -Wno-unused-package-subroutine # mdr_fp_pkg operators used by a unit bench
SLANG_WAIVE += -Wno-unused-parameter          # an unused Cfg carries a Verilator waiver with its reason
SLANG_WAIVE += -Wno-unused-port               # an unread port carries a Verilator waiver with its reason

lint:
	verilator --lint-only -Wall --top-module $(TOP) -F $(FILELIST)
	slang --top $(TOP) -F $(FILELIST) -Weverything -Werror $(SLANG_WAIVE) --error-limit 20

# ELABORATION
elab:
	$(ELAB_CMD)

# TESTS
# Every test module runs even when another fails. The summary then fails the
# target on any failure that the known-issues list does not name.
test:
	rm -rf $(BUILD)/test
	$(MAKE) --no-print-directory test-model test-units test-top
	python3 dv/summarize.py $(BUILD)/test $(KNOWN)

test-model:
	mkdir -p $(BUILD)/test/model
	python3 -m pytest -q dv/model --junitxml=$(BUILD)/test/model/results_model.xml -p no:cacheprovider || true
	test -f $(BUILD)/test/model/results_model.xml || echo '<testsuites><testsuite name="model"><testcase classname="model" name="run"><error message="pytest left no results"/></testcase></testsuite></testsuites>' > $(BUILD)/test/model/results_model.xml

test-units: $(addprefix unit-,$(UNITS))

test-top: $(addprefix top-,$(TOP_TESTS))

unit-%:
	$(SIM_RUN) $(BUILD)/test/unit_$* $(or $(TB_$*),tb_$*) test_$* dv/unit/$* dv/unit/$*/files.f || true

top-%:
	$(SIM_RUN) $(BUILD)/test/top_$* $(TOP) $* dv/tests $(FILELIST) $(SIM_RANDOM_START) || true

# COVERAGE
coverage:
	python3 dv/coverage.py $(BUILD)/coverage $(TOP_TESTS)

# FORMAL
formal:
	bash formal/run.sh $(BUILD)/formal

# MUTANTS
mutants:
	python3 dv/mutants/mutants.py run $(BUILD)/mutants

# SYNTHESIS
synth:
	$(SYNTH_CMD)

# LAYOUT
# Units are laid out one by one from pnr/config.mk and pnr/mdr_unit.sdc, each at the
# configuration named by its PNR_PARAMS entry (the product configuration without one).
# A unit whose flow stops leaves reports missing, which the report reader fails on.
PNR_UNITS := cmd_proc mem_arb draw_table prim_asm setup_route tri_setup line_setup binner tile_sched \
  raster interp depth color tile_buf

pnr: $(addprefix pnr-,$(PNR_UNITS))
	python3 pnr/check_reports.py $(BUILD)/pnr $(PNR_UNITS)

pnr-%:
	$(PNR_CMD) $* $(BUILD)/pnr/$* $(PNR_PARAMS_$*) || true

# GATE LEVEL
# The full-size netlist of synthesis runs the frame of dv/gate from unknown start values
gate: $(BUILD)/synth/$(TOP).v
	$(GATE_CMD) $(BUILD)/synth/$(TOP).v $(BUILD)/gate

$(BUILD)/synth/$(TOP).v: $(FILELIST) $(wildcard rtl/*.sv)
	$(SYNTH_CMD)

clean:
	rm -rf $(BUILD)
