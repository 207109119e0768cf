# Build, check and test targets of the engine; the tool commands live in tools/tools.mk

include tools/tools.mk

TOP := aln_nma
BUILDS := large small
RTL_SOURCES := $(wildcard rtl/*.sv rtl/common/*.sv rtl/include/*.svh)
JOBS ?= $(shell nproc)
TESTS ?=
BUILD ?=
COV_SET ?= small

.PHONY: help lint lint-verilator lint-slang lint-format lint-sync elab test test-full coverage formal model synth mutants clean

help:
	@echo "make lint      Verilator and slang on each build, Verible format check of rtl/, registers behind mesh_link_up_i (yosys)"
	@echo "make elab      synthesis lint of each build: latches, loops, undriven and multiply driven nets"
	@echo "make test      every test of dv/tests.list in the simulator from a random start (TESTS=a,b for some, BUILD=small to override, SIM_START= for none)"
	@echo "make test-full the rows of dv/tests_full.list: fair sharing at 1,000 ENQs a core and the aggressor workload over 40 hop-latency draws (outside CI, TESTS=a,b)"
	@echo "make coverage  line and branch coverage of rtl/ in Verilator from the unit tests and the Small top-level tests but the long ones (COV_SET=unit or all, TESTS=a,b)"
	@echo "make formal    every formal/*/*.sby proof"
	@echo "make model     every model/*.m through rumur, five minutes each (outside CI, MODEL_THREADS=n)"
	@echo "make synth     full-size synthesis of $(TOP) for ASAP7 with syn/aln_nma.sdc (outside CI)"
	@echo "make mutants   every row of dv/mutants.tsv against its test"
	@echo "make pnr       layout of the units in PNR_UNITS (unit or unit:small), then equivalence of each routed netlist (outside CI)"
	@echo "make gate      Small-build netlist in the simulator: reset from X and one top-level test (outside CI)"
	@echo "make area      cells, flip-flops and area per unit of the Large build (outside CI)"
	@echo "make clean     remove build/"

lint: lint-verilator lint-slang lint-format lint-sync

lint-verilator:
	@scripts/check_sources.sh rtl/aln_files.f
	@for build in $(BUILDS); do \
	  echo "verilator $$build"; \
	  verilator --lint-only -Wall --top-module $(TOP) lint/verilator.vlt -f rtl/aln_$$build.f || exit 1; \
	done

lint-slang:
	@scripts/check_sources.sh rtl/aln_files.f
	@for build in $(BUILDS); do \
	  echo "slang $$build"; \
	  slang --quiet --top $(TOP) -f lint/slang.args -f rtl/aln_$$build.f || exit 1; \
	done

lint-format:
	@echo "verible format check"
	@out=$$(verible-verilog-format --verify --inplace $(filter %.sv,$(RTL_SOURCES)) 2>&1); \
	  status=$$?; \
	  if [ $$status -ne 0 ] || [ -n "$$out" ]; then echo "$$out"; echo "format check failed"; exit 1; fi

# The partner's link-up falls with its reset at any point of the clock period, so exactly one
# register, the first flop of its synchronizer, may take it
lint-sync:
	@scripts/check_sources.sh rtl/aln_files.f
	@command -v yosys > /dev/null || { echo "error: yosys is not installed"; exit 1; }
	@mkdir -p build/lint
	@for build in $(BUILDS); do \
	  echo "link-up synchronizer $$build"; \
	  yosys -q -l build/lint/link_sync_$$build.log \
	    -p "read_slang --unroll-limit=1000000 -f rtl/aln_$$build.f --top $(TOP); script lint/link_sync.ys" > /dev/null 2>&1 \
	    || { sed -n '/^ERROR/,$$p' build/lint/link_sync_$$build.log; \
	         echo "link-up synchronizer check of the $$build build failed, see build/lint/link_sync_$$build.log"; \
	         exit 1; }; \
	done

elab:
	@scripts/check_sources.sh rtl/aln_files.f
	@mkdir -p build/elab
	@for build in $(BUILDS); do \
	  echo "synthesis lint $$build"; \
	  $(call ELAB_CMD,$(TOP),rtl/aln_$$build.f) > build/elab/$$build.log 2>&1 \
	    || { cat build/elab/$$build.log; echo "synthesis lint of the $$build build failed"; exit 1; }; \
	done

test:
	@SIM_CMD="$(SIM_CMD)" SIM_BATCH_CMD="$(SIM_BATCH_CMD)" SIM_START="$(SIM_START)" TESTS="$(TESTS)" JOBS="$(JOBS)" BUILD="$(BUILD)" scripts/run_tests.sh

# Fair sharing at the full workload, hours per row, so no time limit short of a day
test-full:
	@TEST_LIST=dv/tests_full.list TEST_LOG_DIR=$${TEST_LOG_DIR:-build/test_full} TEST_TIMEOUT=$${TEST_TIMEOUT:-86400} \
	  SIM_CMD="$(SIM_CMD)" SIM_BATCH_CMD="$(SIM_BATCH_CMD)" SIM_START="$(SIM_START)" TESTS="$(TESTS)" \
	  JOBS="$(JOBS)" BUILD="$(BUILD)" scripts/run_tests.sh

coverage:
	@TESTS="$(TESTS)" COV_SET="$(COV_SET)" JOBS="$(JOBS)" scripts/run_coverage.sh

formal:
	@JOBS="$(JOBS)" scripts/run_formal.sh

model:
	@scripts/run_models.sh

synth:
	@scripts/check_sources.sh rtl/aln_files.f
	$(SYNTH_CMD) $(TOP) rtl/aln_large.f syn/aln_nma.sdc build/synth

mutants:
	@SIM_CMD="$(SIM_CMD)" SIM_BUILD_CMD="$(SIM_BUILD_CMD)" JOBS="$(JOBS)" scripts/mutants_run.sh

clean:
	rm -rf build

# Layout, equivalence, gate-level runs and area per unit, outside CI
PNR_UNITS ?= aln_notify aln_regs:small aln_cache_maint aln_core_fe_read aln_admission:tiny aln_fifo \
  aln_desc_lookup aln_desc_forward aln_desc_ops aln_desc_miss aln_desc_miss_regs aln_desc_banks \
  aln_desc_tags:small aln_core_fe_launch_fifo aln_mesh_adapter aln_atomic_seq aln_order_track \
  aln_order_wait:small aln_mover_sink_write aln_mover_sink_log aln_mover_sink_track:tiny \
  aln_core_fe_write aln_mem_tables aln_mem_slots aln_mem_issue:tiny
AREA_UNITS := aln_core_fe aln_mesh_adapter aln_admission aln_order_table aln_desc_cache \
  aln_atomic_seq aln_queue_mgr aln_payload_mover aln_graph_copy aln_cache_maint aln_mem_port \
  aln_notify aln_regs

.PHONY: pnr gate area

pnr:
	@scripts/check_sources.sh rtl/aln_files.f
	@status=0; \
	  $(PNR_CMD) $(PNR_UNITS) || status=1; \
	  $(EQUIV_CMD) $(PNR_UNITS) || status=1; \
	  exit $$status

gate:
	@scripts/check_sources.sh rtl/aln_files.f
	$(GATE_CMD)

area:
	@scripts/check_sources.sh rtl/aln_files.f
	$(AREA_CMD) build/area $(AREA_UNITS)
