TOP      := mdr_rast
FILELIST := rtl/mdr_rast.f
BUILD    := build
KNOWN    := doc/known_issues.rst

include tools/tools.mk

# Unit testbenches: folder under dv/unit, top module, test module
UNIT_TESTS := \
  cmd_proc:tb_cmd_proc:test_cmd_proc \
  mem_arb:tb_mem_arb:test_mem_arb \
  prim_asm:tb_prim_asm:test_prim_asm \
  line_setup:tb_line_setup:test_line_setup \
  recip:tb_recip:test_recip \
  tri_setup:tb_tri_setup:test_tri_setup \
  interp_persp:tb_interp_persp:test_interp_persp \
  binner:tb_binner:test_binner \
  tile_sched:tb_tile_sched:test_tile_sched \
  tile_buf:tb_tile_buf:test_tile_buf \
  raster:tb_raster:test_raster \
  interp:tb_interp:test_interp \
  depth_color:tb_depth_color:test_depth_color

# Top-level test modules in dv/tests
TOP_TESTS := \
  test_top_smoke \
  test_top_geometry \
  test_top_lines \
  test_top_modes \
  test_top_system

.PHONY: all lint elab test test-model test-units test-top coverage synth clean

all: lint elab test

# LINT
lint:
	verilator --lint-only -Wall --top-module $(TOP) -F $(FILELIST)
	slang --top $(TOP) -F $(FILELIST) -Weverything -Wno-unused-but-set-variable -Wno-unused-param \
	  -Wno-implicit-port-type-mismatch --error-limit 20

# ELABORATION
elab:
	$(ELAB_CMD)

# TESTS
test: test-model test-units test-top
	python3 dv/summarize.py $(BUILD)/test $(KNOWN)

test-model:
	mkdir -p $(BUILD)/test/model
	python3 -m pytest -q dv/model --junitxml=$(BUILD)/test/model/results_model.xml -p no:cacheprovider || true
	test -f $(BUILD)/test/model/results_model.xml || echo '<testsuites><testsuite name="model"><testcase classname="model" name="run"><error message="pytest left no results"/></testcase></testsuite></testsuites>' > $(BUILD)/test/model/results_model.xml

test-units:
	@for entry in $(UNIT_TESTS); do \
	  unit=$${entry%%:*}; rest=$${entry#*:}; top=$${rest%%:*}; module=$${rest#*:}; \
	  echo "== unit $$unit"; \
	  $(SIM_RUN) $(BUILD)/test/unit_$$unit $$top $$module dv/unit/$$unit dv/unit/$$unit/files.f || true; \
	done

test-top:
	@for module in $(TOP_TESTS); do \
	  echo "== top $$module"; \
	  $(SIM_RUN) $(BUILD)/test/top_$$module $(TOP) $$module dv/tests $(FILELIST) || true; \
	done

# COVERAGE
coverage:
	bash dv/coverage.sh $(BUILD)/coverage

# SYNTHESIS
synth:
	$(SYNTH_CMD)

clean:
	rm -rf $(BUILD)
