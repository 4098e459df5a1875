BUILD ?= build

COVERAGE_DIR := $(BUILD)/tb
RUNS_DIR := $(COVERAGE_DIR)/runs
LINE_MIN := 90
BRANCH_MIN := 90
COVER_FILE := dv/checkers/erd_cover.sv

# The data come from the runs of the top-level test list (dv/tests/tests.mk), whose build carries
# line and cover-point coverage, so this file only merges and reports them.

# EXCLUSIONS
# One file:line:word per entry. The word must still appear on that RTL line, or the target fails.
# Every entry is listed with its reason in doc/test_plan.rst.

# Constant functions, evaluated only during elaboration for localparams
EXCLUDE := \
	rtl/erd_audit_counters.sv:34:word_of \
	rtl/erd_audit_counters.sv:35:REG_REASON_COUNT \
	rtl/erd_check_eval.sv:57:flag_set \
	rtl/erd_check_eval.sv:58:flag_of \
	rtl/erd_dadda_tree.sv:12:dadda_target \
	rtl/erd_dadda_tree.sv:13:target \
	rtl/erd_dadda_tree.sv:14:target \
	rtl/erd_dadda_tree.sv:15:target \
	rtl/erd_dadda_tree.sv:18:level_count \
	rtl/erd_dadda_tree.sv:19:levels \
	rtl/erd_dadda_tree.sv:20:height \
	rtl/erd_dadda_tree.sv:21:dadda_target \
	rtl/erd_dadda_tree.sv:22:levels \
	rtl/erd_dadda_tree.sv:24:levels \
	rtl/erd_dadda_tree.sv:27:height_after \
	rtl/erd_dadda_tree.sv:28:ROWS \
	rtl/erd_dadda_tree.sv:29:dadda_target \
	rtl/erd_dadda_tree.sv:30:height \
	rtl/erd_notional_mul.sv:85:scale_term_count \
	rtl/erd_notional_mul.sv:86:count \
	rtl/erd_notional_mul.sv:87:SCALE_WIDTH \
	rtl/erd_notional_mul.sv:88:BPS_SCALE \
	rtl/erd_notional_mul.sv:90:count \
	rtl/erd_notional_mul.sv:93:scale_term_shift \
	rtl/erd_notional_mul.sv:94:seen \
	rtl/erd_notional_mul.sv:95:shift \
	rtl/erd_notional_mul.sv:96:SCALE_WIDTH \
	rtl/erd_notional_mul.sv:97:BPS_SCALE \
	rtl/erd_notional_mul.sv:98:bit_index \
	rtl/erd_notional_mul.sv:99:seen \
	rtl/erd_notional_mul.sv:102:shift

# Default arm of the command engine case, which only ever holds one of its five named states
EXCLUDE += rtl/erd_regs.sv:471:default

# Single-product arm of the product chain, whose input is tied to 0 in the order, report and lot
# chains. The tick chain takes it, but the line is excluded for every instance.
EXCLUDE += rtl/erd_product_chain.sv:51:single_issue

# POINT TABLE
# Prints type, file, line, comment, hierarchy and count of every point of a coverage data file.
define POINTS_AWK
BEGIN { FS = "\001"; OFS = "\t" }
/^C / {
  count = $$0
  sub(/.*\047 /, "", count)
  file = ""; line = ""; type = ""; comment = ""; hier = ""
  for (field = 2; field <= NF; field++) {
    split($$field, pair, "\002")
    value = pair[2]
    sub(/\047.*/, "", value)
    if (pair[1] == "f") file = value
    else if (pair[1] == "l") line = value
    else if (pair[1] == "t") type = value
    else if (pair[1] == "o") comment = value
    else if (pair[1] == "h") hier = value
  }
  print type, file, line, comment, hier, count
}
endef
export POINTS_AWK

# SUMMARY
# Lines come from the lcov records. Branches are the arm points of every if and case, which line
# coverage types as branch when both arms sit on one line.
define SUMMARY_AWK
BEGIN { FS = "\t" }
FILENAME ~ /\.info$$/ {
  if ($$0 ~ /^SF:/) { unit = substr($$0, 4); units[unit] = 1 }
  if ($$0 ~ /^DA:/) {
    split(substr($$0, 4), record, ",")
    lines[unit]++; line_total++
    if (record[2] > 0) { lines_hit[unit]++; line_hit++ }
    else print "line", unit, record[1] > uncovered
  }
  next
}
$$1 == "branch" || $$1 == "line" && $$4 ~ /^(if|else|elsif|case)$$/ {
  units[$$2] = 1
  branches[$$2]++; branch_total++
  if ($$6 > 0) { branches_hit[$$2]++; branch_hit++ }
  else print "branch", $$2, $$3 " " $$4 > uncovered
}
END {
  printf "%-32s %17s %17s\n", "unit", "lines", "branches"
  for (unit in units)
    printf "%-32s %7d/%-5d %3d%% %7d/%-5d %3d%%\n", unit, lines_hit[unit], lines[unit],
      lines[unit] ? 100 * lines_hit[unit] / lines[unit] : 100, branches_hit[unit],
      branches[unit], branches[unit] ? 100 * branches_hit[unit] / branches[unit] : 100 | "sort"
  close("sort")
  printf "total lines %d/%d %.1f%%, branches %d/%d %.1f%%\n", line_hit, line_total,
    line_total ? 100 * line_hit / line_total : 0, branch_hit, branch_total,
    branch_total ? 100 * branch_hit / branch_total : 0
  if (line_total == 0 || branch_total == 0) { print "no RTL coverage points found"; exit 1 }
  failed = 0
  if (line_hit * 100 < line_min * line_total) { print "lines below " line_min "%"; failed = 1 }
  if (branch_hit * 100 < branch_min * branch_total) { print "branches below " branch_min "%"; failed = 1 }
  exit failed
}
endef
export SUMMARY_AWK

.PHONY: all report

all: report

# The report step reads whatever the runs left, so it can be repeated alone.
report:
	@pass=$$(cat $(RUNS_DIR)/*.status 2>/dev/null | grep -c '^PASS'); \
	fail=$$(cat $(RUNS_DIR)/*.status 2>/dev/null | grep -c '^FAIL'); \
	known=$$(cat $(RUNS_DIR)/*.status 2>/dev/null | grep -c '^KNOWN'); \
	echo "coverage runs: $$pass passed, $$fail failed, $$known known failures"; \
	[ $$pass -gt 0 ] || { echo "no passing run to measure"; exit 1; }; \
	echo $$fail > $(COVERAGE_DIR)/failed_runs.txt
	@verilator_coverage --write $(COVERAGE_DIR)/merged.dat $(RUNS_DIR)/*.dat
	@awk "$$POINTS_AWK" $(COVERAGE_DIR)/merged.dat > $(COVERAGE_DIR)/points.txt
	@for entry in $(EXCLUDE); do \
	  file=$${entry%%:*}; rest=$${entry#*:}; line=$${rest%%:*}; word=$${rest#*:}; \
	  sed -n "$${line}p" $$file | grep -qw -- "$$word" || \
	    { echo "exclusion $$entry no longer matches its line"; exit 1; }; \
	done
	@{ head -1 $(COVERAGE_DIR)/merged.dat; \
	  grep -a "^C '.f.rtl/" $(COVERAGE_DIR)/merged.dat | grep -a -e ".t.line." -e ".t.branch." | \
	  grep -a -v -e '^$$' $(foreach entry,$(EXCLUDE),-e "$(firstword $(subst :, ,$(entry))).l.$(word 2,$(subst :, ,$(entry))).") ; \
	} > $(COVERAGE_DIR)/rtl.dat
	@verilator_coverage --write-info $(COVERAGE_DIR)/rtl.info $(COVERAGE_DIR)/rtl.dat
	@awk "$$POINTS_AWK" $(COVERAGE_DIR)/rtl.dat > $(COVERAGE_DIR)/rtl_points.txt
	@rm -rf $(COVERAGE_DIR)/annotated
	@verilator_coverage --annotate $(COVERAGE_DIR)/annotated --annotate-all --annotate-points \
	  $(COVERAGE_DIR)/rtl.dat > /dev/null
	@rm -f $(COVERAGE_DIR)/uncovered.txt; status=0; \
	echo "RTL coverage (lines and branches, rtl/ only):"; \
	awk -v line_min=$(LINE_MIN) -v branch_min=$(BRANCH_MIN) \
	  -v uncovered=$(COVERAGE_DIR)/uncovered.txt "$$SUMMARY_AWK" \
	  $(COVERAGE_DIR)/rtl.info $(COVERAGE_DIR)/rtl_points.txt || status=1; \
	echo "uncovered lines and branches: $(COVERAGE_DIR)/uncovered.txt"; \
	echo "annotated sources: $(COVERAGE_DIR)/annotated"; \
	echo "cover points:"; \
	awk -F '\t' '$$1 == "user" && $$5 ~ /u_erd_cover/ { printf "%-40s %d\n", $$4, $$6 }' \
	  $(COVERAGE_DIR)/points.txt | sort > $(COVERAGE_DIR)/cover_points.txt; \
	cat $(COVERAGE_DIR)/cover_points.txt; \
	planned=$$(grep -c '^ *cover_[a-z_]* :' $(COVER_FILE)); \
	found=$$(wc -l < $(COVERAGE_DIR)/cover_points.txt); \
	missing=$$(awk '$$2 == 0' $(COVERAGE_DIR)/cover_points.txt | wc -l); \
	echo "cover points: $$((found - missing)) of $$planned hit"; \
	[ $$found -eq $$planned ] || { echo "$$planned cover points planned, $$found in the data"; status=1; }; \
	[ $$missing -eq 0 ] || { echo "$$missing cover points never hit"; status=1; }; \
	[ $$(cat $(COVERAGE_DIR)/failed_runs.txt) -eq 0 ] || { echo "failed runs are not counted"; status=1; }; \
	exit $$status
