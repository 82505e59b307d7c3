# make mutants: every row of dv/mutants/mutants.tsv applied to its own exported copy of HEAD
# and run against its test (dv/mutants/run_mutant.sh), rows in parallel under the make's -j,
# each row's make at -j1 under a wall-clock limit. Writes $(BUILD)/mutants/<id>.result once
# (remove it to run the row again; rm -rf $(BUILD)/mutants runs every row again) and
# fails unless every row is KILLED or EQUIVALENT, apart from at most two rows waived in the
# table's note column with a reason and the rows whose survival is a listed known issue. It
# then prints mutant_units: U of V, the units (folders of rtl/) with more than 3 % of the
# population (dv/mutants/population.sh, on this tree) and of those the U with a row, and
# fails unless every one of them has a row. The table's second part (the previous campaign's
# rows, ids old-*) is not run.
MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_OUT := $(BUILD)/mutants
MUTANT_TIMEOUT_S ?= 3600
MUTANT_IDS := $(shell awk -F'\t' '$$1 ~ /^[0-9]+$$/ { print $$1 }' $(MUTANT_TABLE))
MUTANT_WAIVED := $(shell awk -F'\t' '$$1 ~ /^[0-9]+$$/ && $$9 ~ /^waived ./ { print $$1 }' \
  $(MUTANT_TABLE))
# Rows whose survival is a listed known issue ("known survivor: <reason>" in the note, also in
# doc/known-issues.rst): printed as survivors, like a listed failing test they do not fail the
# run, and they are no waiver.
MUTANT_KNOWN := $(shell awk -F'\t' '$$1 ~ /^[0-9]+$$/ && $$9 ~ /known survivor: ./ { print $$1 }' \
  $(MUTANT_TABLE))

.PHONY: mutants
mutants: $(MUTANT_IDS:%=$(MUTANT_OUT)/%.result)
	@cat $^ | awk -v waived=" $(MUTANT_WAIVED) " -v known=" $(MUTANT_KNOWN) " ' \
	  { n[$$1]++ } \
	  $$1 == "SURVIVED" && index(waived, " " $$2 " ") { w++; next } \
	  $$1 == "SURVIVED" && index(known, " " $$2 " ") { k++; print "known survivor: row " $$2; \
	    next } \
	  $$1 != "KILLED" && $$1 != "EQUIVALENT" { bad++ } \
	  END { printf "mutants: %d rows, %d killed, %d equivalent, %d survived (%d waived, %d " \
	    "known survivors), %d errors\n", NR, n["KILLED"], n["EQUIVALENT"], n["SURVIVED"], w, \
	    k, n["ERROR"]; exit (bad > 0 || w > 2 || NR != 30) }'; rows=$$?; \
	dv/mutants/population.sh > $(MUTANT_OUT)/population.tsv || exit 1; \
	awk -F'\t' ' \
	  FNR == NR { split($$1, p, "/"); n[p[2]]++; total++; next } \
	  $$1 ~ /^[0-9]+$$/ { split($$2, p, "/"); row[p[2]] = 1 } \
	  END { for (u in n) if (n[u] > 0.03 * total) { v++; if (u in row) k++; else miss = miss " " u } \
	    printf "mutant_units: %d of %d (units with a row of those with more than 3 %% of the " \
	      "%d logic lines)%s\n", k, v, total, (miss == "" ? "" : "; without a row:" miss); \
	    exit (total == 0 || k != v) }' $(MUTANT_OUT)/population.tsv $(MUTANT_TABLE) && \
	exit $$rows

$(MUTANT_OUT)/%.result:
	@mkdir -p $(MUTANT_OUT)
	@dv/mutants/run_mutant.sh $(MUTANT_TABLE) $* $(MUTANT_OUT) $(MUTANT_TIMEOUT_S) > $@.tmp
	@mv $@.tmp $@
	@cat $@
