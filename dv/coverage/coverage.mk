# Coverage of the RTL over the unit and top-level tests
#
# Every unit test build and the default top-level build carry line and cover-point coverage
# (COVERAGE_FLAGS), and every run leaves its own data file: coverage*.dat in a unit's build
# folder and <test>.dat beside the log of each top-level test. make coverage merges the files
# of the unit tests, of the default build's ci set and of the three-lane build's sets in
# TB_LANES_SETS. The other top-level builds are not instrumented, as their sets repeat tests
# of the default build on other parameters. A test in TB_KNOWN_FAIL adds its file when it has one.
# Only the three-lane build holds the points of dv/tb/tb_lanes3_cover.sv, so they are expected
# only when TB_LANES_SETS names a set.

COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_UNITS := alpha common csr dct ent fetch front pack proxy qsearch rcount sbuf
COVERAGE_COVER_FILES := dv/checkers/rsl_cover.sv dv/alpha/tb_alpha_cover.sv dv/tb/tb_alpha_cover.sv \
	dv/tb/tb_interlaced_cover.sv dv/tb/tb_proxy_cover.sv dv/fetch/tb_fetch_cover.sv
# Points that only the three-lane build instantiates, expected when its sets run
COVERAGE_COVER_FILES += $(if $(TB_LANES_SETS),dv/tb/tb_lanes3_cover.sv)
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
COVERAGE_TARGET := 90

.PHONY: coverage

coverage:
	@mkdir -p $(COVERAGE_DIR)
	@echo "coverage: checking the data files of every test"
	@missing=0; files=""; \
	for unit in $(COVERAGE_UNITS); do \
	  found=$$(find $(BUILD)/$$unit -name 'coverage*.dat' 2>/dev/null | sort || true); \
	  if [ -z "$$found" ]; then echo "coverage: no data from test-$$unit"; missing=1; fi; \
	  files="$$files $$found"; \
	done; \
	for test in $$(awk '!/^#/ && $$2 ~ /(^|,)ci(,|$$)/ {print $$1}' dv/tb/tests.txt); do \
	  file=$(call tb_dir,default)/logs-ci/$$test.dat; \
	  if [ -s $$file ]; then files="$$files $$file"; \
	  elif [[ " $(TB_KNOWN_FAIL) " != *" default:$$test "* ]]; then \
	    echo "coverage: no data from top-level test $$test"; missing=1; \
	  fi; \
	done; \
	for set in $(TB_LANES_SETS); do \
	  for test in $$(awk -v set=$$set '!/^#/ && index("," $$2 ",", "," set ",") {print $$1}' dv/tb/tests.txt); do \
	    file=$(call tb_dir,lanes3)/logs-$$set/$$test.dat; \
	    if [ -s $$file ]; then files="$$files $$file"; \
	    elif [[ " $(TB_KNOWN_FAIL) " != *" lanes3:$$test "* ]]; then \
	      echo "coverage: no data from top-level test $$test of the lanes3 build"; missing=1; \
	    fi; \
	  done; \
	done; \
	if [ $$missing -ne 0 ]; then echo "FAIL: coverage data missing, run make test first"; exit 1; fi; \
	newest=$$(ls -t $(RTL_FILES) | head -n 1); \
	for file in $$files; do \
	  if [ $$file -ot $$newest ]; then \
	    echo "FAIL: $$file is older than the RTL"; exit 1; \
	  fi; \
	done; \
	echo "coverage: merging $$(echo $$files | wc -w) data files"; \
	verilator_coverage --write $(COVERAGE_DIR)/merged.dat $$files
	verilator_coverage --write-info $(COVERAGE_DIR)/merged.info $(COVERAGE_DIR)/merged.dat
	verilator_coverage --annotate $(COVERAGE_DIR)/annotated --annotate-min 1 \
		$(COVERAGE_DIR)/merged.dat > $(COVERAGE_DIR)/annotate.log
	python3 dv/coverage/coverage.py $(COVERAGE_DIR)/merged.dat --exclusions $(COVERAGE_EXCLUSIONS) \
		--target $(COVERAGE_TARGET) $(addprefix --cover-file ,$(COVERAGE_COVER_FILES)) | tee $(COVERAGE_DIR)/summary.txt
