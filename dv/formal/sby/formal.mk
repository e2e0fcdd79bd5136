# Formal proofs of the tracker unit

SHELL := /bin/bash
BUILD ?= build
SBY ?= sby
FORMAL_JOBS ?= 8
FORMAL_TIME_LIMIT ?= 1800

FORMAL_SBY := dv/formal/sby/bzd_tracker.sby
FORMAL_DIR := $(BUILD)/formal
FORMAL_TOOLS := $(SBY) yosys yosys-smtbmc bitwuzla perl timeout
FORMAL_RTL := $(filter-out %_chk.sv,$(wildcard rtl/tracker/*.sv))

# The build size of the proofs, as a file list of its macros (empty at full size)
FORMAL_SIZE_LIST := $(FORMAL_DIR)/size-$(or $(SIZE),full).f

# Proofs on the unchanged unit, each a task of the .sby file
FORMAL_PROOFS := locks hold count ack retry progress

# Planted faults: the file, the line as written, the faulty line and the task that must fail
# (the fault's own name when not given). Each is applied to a copy of the unit.
FORMAL_FAULTS := locks count ack ack_sent retry progress hold

FAULT_locks_FILE := bzd_tracker_search.sv
FAULT_locks_FROM := assign block_match[i] = active[i] && !trk[i].region_lock
FAULT_locks_TO := assign block_match[i] = active[i] && trk[i].region_lock
FAULT_count_FILE := bzd_tracker_screen.sv
FAULT_count_FROM := OP_FWDDATA: ack_accept = take_forward;
FAULT_count_TO := OP_FWDDATA: begin ack_accept = take_forward; update_count = take_forward; end
FAULT_ack_FILE := bzd_tracker_screen.sv
FAULT_ack_FROM := assign entry_live = active[ack.tracker] && (gen[ack.tracker] == ack.gen);
FAULT_ack_TO := assign entry_live = active[ack.tracker];
FAULT_ack_TASK := ack_bmc
FAULT_ack_sent_FILE := bzd_tracker_screen.sv
FAULT_ack_sent_FROM := assign open_cores[t] = trk[t].pending_cores & sent_cores[t];
FAULT_ack_sent_TO := assign open_cores[t] = (trk[t].kind == TRK_REQ) ? trk[t].pending_cores : (trk[t].pending_cores & sent_cores[t]);
FAULT_ack_sent_TASK := ack_bmc
FAULT_hold_FILE := bzd_tracker_hold.sv
FAULT_hold_FROM := bzd_region_hit(trk[i].addr, fresh_addr, care & fresh_care);
FAULT_hold_TO := bzd_region_hit(trk[i].addr, fresh_addr, fresh_care);
FAULT_retry_FILE := bzd_retry_queue.sv
FAULT_retry_FROM := older[e] <= used;
FAULT_retry_TO := older[e] <= ~used;
FAULT_progress_FILE := bzd_retry_queue.sv
FAULT_progress_FROM := WAIT_SET: wake[e] = (ret_set == entry_wait[e].set);
FAULT_progress_TO := WAIT_SET: wake[e] = (ret_set == entry_wait[e].set) && (ret_tid == entry_wait[e].tid);

PROOF_RESULTS := $(FORMAL_PROOFS:%=$(FORMAL_DIR)/%.result)
FAULT_RESULTS := $(FORMAL_FAULTS:%=$(FORMAL_DIR)/fault-%.result)
FAULT_UNITS := $(FORMAL_FAULTS:%=$(FORMAL_DIR)/rtl/fault-%/.done)
FORMAL_RESULTS := $(PROOF_RESULTS) $(FAULT_RESULTS)

# Run every proof and every planted fault, then report them all
formal:
	@missing=""; for tool in $(FORMAL_TOOLS); do \
	  command -v $$tool > /dev/null || missing="$$missing $$tool"; \
	done; \
	if [[ -n $$missing ]]; then echo "formal: not installed:$$missing"; exit 1; fi
	@rm -f $(FORMAL_RESULTS)
	@echo "Running $(words $(FORMAL_PROOFS)) proofs and $(words $(FORMAL_FAULTS)) planted faults at the $(or $(SIZE),full) size, $(FORMAL_JOBS) at a time"
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j $(FORMAL_JOBS) -f $(firstword $(MAKEFILE_LIST)) $(FORMAL_RESULTS) || true; \
	echo "Formal results"; status=0; \
	printf '%-20s %-6s %-26s %8s\n' run result scope seconds; \
	for result in $(FORMAL_RESULTS); do \
	  run=$$(basename $$result .result); \
	  if [[ -f $$result ]]; then \
	    IFS='|' read -r verdict scope seconds detail < $$result; \
	  else \
	    verdict=FAIL; scope="-"; seconds="-"; detail="no result"; \
	  fi; \
	  printf '%-20s %-6s %-26s %8s  %s\n' $$run "$$verdict" "$$scope" "$$seconds" "$$detail"; \
	  [[ $$verdict == PASS ]] || status=1; \
	done; \
	echo "Formal took $$(( $$(date +%s) - start )) s with $(FORMAL_JOBS) runs at a time"; \
	if [[ $$status == 0 ]]; then echo "formal: every proof passed and every planted fault was caught"; \
	else echo "formal: FAILED"; fi; \
	exit $$status

# The same run for CI, with one run per core
formal-ci: FORMAL_JOBS := $(shell nproc)
formal-ci: formal

$(FORMAL_SIZE_LIST): $(wildcard rtl/sizes.mk)
	@mkdir -p $(@D)
	@printf '%s\n' $(SIZE_DEFINES) > $@

# Copy the unit, which the planted faults then change
$(FORMAL_DIR)/rtl/unit/.done: $(FORMAL_RTL)
	@mkdir -p $(@D)
	@cp $(FORMAL_RTL) $(@D)/
	@touch $@

# Apply one planted fault to a copy of the unit
$(FAULT_UNITS): $(FORMAL_DIR)/rtl/fault-%/.done: $(FORMAL_DIR)/rtl/unit/.done
	@mkdir -p $(@D)
	@cp $(FORMAL_DIR)/rtl/unit/*.sv $(@D)/
	@FROM='$(FAULT_$*_FROM)' TO='$(FAULT_$*_TO)' perl -pi -e 's/\Q$$ENV{FROM}\E/$$ENV{TO}/' $(@D)/$(FAULT_$*_FILE)
	@if cmp -s $(@D)/$(FAULT_$*_FILE) $(FORMAL_DIR)/rtl/unit/$(FAULT_$*_FILE); then \
	  echo "formal: fault $* was not applied, its line is gone from $(FAULT_$*_FILE)"; exit 1; \
	fi
	@touch $@

# $(call formal_run,RUN,TASK,RTL DIR,EXPECTED STATUS,FAULT)
# A result file holds verdict|scope|seconds|detail.
define formal_run
	@echo "START $(1)"
	@rm -rf $(FORMAL_DIR)/$(1)
	@start=$$(date +%s); \
	BZD_FV_RTL=$(abspath $(3)) BZD_FV_SIZE=$(abspath $(FORMAL_SIZE_LIST)) timeout $(FORMAL_TIME_LIMIT) $(SBY) -f -d $(FORMAL_DIR)/$(1) $(FORMAL_SBY) $(2) \
	  > $(FORMAL_DIR)/$(1).log 2>&1; \
	seconds=$$(( $$(date +%s) - start )); \
	dir=$(FORMAL_DIR)/$(1); \
	status=$$(awk '{print $$1; exit}' $$dir/status 2> /dev/null); \
	mode=$$(awk '$$1 == "mode" {print $$2}' $$dir/config.sby 2> /dev/null); \
	depth=$$(awk '$$1 == "depth" {print $$2}' $$dir/config.sby 2> /dev/null); \
	where=$$(grep -m 1 -o 'failed assertion [^ ]* at [^ ]*' $$dir/logfile.txt 2> /dev/null | awk '{print $$NF}'); \
	if [[ $$mode == prove ]]; then scope="full, k-induction $$depth"; \
	else scope="bounded, $$depth cycles"; fi; \
	if [[ -z $$status ]]; then line="FAIL|$$scope|$$seconds|no answer within $(FORMAL_TIME_LIMIT) s, see $$dir.log"; \
	elif [[ $(4) == PASS && $$status == PASS ]]; then line="PASS|$$scope|$$seconds|proved"; \
	elif [[ $(4) == PASS ]]; then line="FAIL|$$scope|$$seconds|$$status at $$where, see $$dir/logfile.txt"; \
	elif [[ $$status == FAIL ]]; then line="PASS|$$scope|$$seconds|fault caught at $$where ($(5))"; \
	elif [[ $$status == PASS ]]; then line="FAIL|$$scope|$$seconds|fault not caught ($(5))"; \
	else line="FAIL|$$scope|$$seconds|$$status, see $$dir/logfile.txt"; fi; \
	echo "$$line" > $(FORMAL_DIR)/$(1).result; \
	echo "DONE  $(1): $$line"
endef

$(FAULT_RESULTS): $(FORMAL_DIR)/fault-%.result: $(FORMAL_DIR)/rtl/fault-%/.done $(FORMAL_SBY) $(FORMAL_SIZE_LIST)
	$(call formal_run,fault-$*,$(or $(FAULT_$*_TASK),$*),$(FORMAL_DIR)/rtl/fault-$*,FAIL,$(FAULT_$*_FILE): $(FAULT_$*_TO))

$(PROOF_RESULTS): $(FORMAL_DIR)/%.result: $(FORMAL_DIR)/rtl/unit/.done $(FORMAL_SBY) $(FORMAL_SIZE_LIST)
	$(call formal_run,$*,$*,$(FORMAL_DIR)/rtl/unit,PASS,)

.PHONY: formal formal-ci
