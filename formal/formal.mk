# Proofs (make formal), run from the repository root

BUILD             ?= build
JOBS              ?= $(shell nproc)
SBY               ?= sby
FORMAL_DIR        ?= $(BUILD)/formal
FORMAL_TIME_LIMIT ?= 600
KNOWN_FAILURES    ?= dv/known_failures.txt

# Each proof is a task of formal/<name>/<name>.sby, written <name>/<task>. The longest proof comes
# first, so that with two jobs or more it starts at once and the others run beside it.
FORMAL_PROOFS ?= async_fifo/prove_any router/prove router/cover async_fifo/prove_start async_fifo/prove_running \
	async_fifo/prove_restart async_fifo/cover async_fifo/cover_running learn_cache/prove learn_cache/prove_present \
	hs_cross/prove hs_cross/prove_flush \
	hs_cross/cover hs_cross/cover_flush

formal_name    = formal_$(subst /,_,$(1))
formal_results = $(foreach proof,$(FORMAL_PROOFS),$(FORMAL_DIR)/$(call formal_name,$(proof))/result)
FORMAL_MAKE_JOBS := $(if $(findstring -j,$(MAKEFLAGS)),,-j$(JOBS))

.PHONY: formal formal-results formal-force

# Per-task time limits, which override FORMAL_TIME_LIMIT. The FIFO proof with resets at any time
# gets what CI's half hour on eight cores leaves it, which is not always enough to decide.
formal_async_fifo_prove_any_TIME_LIMIT ?= 1500

formal_limit = $(or $($(call formal_name,$(1))_TIME_LIMIT),$(FORMAL_TIME_LIMIT))

# A result file holds one line: PASS, FAIL or UNDECIDED, the proof, what was shown and the run time.
# A proof passes only when the solver finished with PASS. A prove task must be unbounded, a cover
# task must reach every cover, and a bmc task passes as bounded at the depth its .sby file states.
# A run stopped at its limit is undecided unless its log already holds a counterexample.
define formal_rule
$(FORMAL_DIR)/$(call formal_name,$(1))/result: formal-force
	@name=$(call formal_name,$(1)); work=$(FORMAL_DIR)/$$$$name/sby; \
	sby_file=formal/$(dir $(1))$(patsubst %/,%,$(dir $(1))).sby; \
	mkdir -p $$(@D); rm -rf $$$$work; \
	test -f $$$$sby_file || { echo "FAIL $$$$name: $$$$sby_file is missing" | tee $$@; exit 0; }; \
	start=$$$$(date +%s); \
	timeout --kill-after=10 $(call formal_limit,$(1)) $(SBY) -f $$$$sby_file -d $$$$work $(notdir $(1)) \
	  > $$(@D)/sby.log 2>&1; status=$$$$?; \
	seconds=$$$$(( $$$$(date +%s) - start )); \
	verdict=$$$$(cat $$$$work/status 2> /dev/null | awk '{print $$$$1}'); \
	mode=$$$$(awk '$$$$1 == "mode" {print $$$$2}' $$$$work/config.sby 2> /dev/null); \
	depth=$$$$(awk '$$$$1 == "depth" {print $$$$2}' $$$$work/config.sby 2> /dev/null); \
	engine=$$$$(sed -n '/^\[engines\]/{n;p}' $$$$work/config.sby 2> /dev/null); \
	case "$$$$mode" in \
	  prove) shown="proved for every depth ($$$$engine)";; \
	  cover) shown="every cover reached within depth $$$$depth";; \
	  bmc) shown="bounded, no counterexample within depth $$$$depth";; \
	  *) shown="unknown mode '$$$$mode'"; verdict=UNKNOWN;; \
	esac; \
	if [ $$$$status -eq 124 -o $$$$status -eq 137 ] && \
	  ! grep -Eq 'was asserted in frame|Writing CEX|failed assertion|Assert failed' $$(@D)/sby.log; then \
	  line="UNDECIDED $$$$name: no result within $(call formal_limit,$(1)) s"; \
	elif [ $$$$status -ne 0 -o "$$$$verdict" != PASS ]; then \
	  line="FAIL $$$$name: $$$${verdict:-no status}, exit $$$$status, $$$$seconds s, see $$(@D)/sby.log"; \
	else \
	  line="PASS $$$$name: $$$$shown, $$$$seconds s"; \
	fi; \
	grep -E 'failed assertion|unreached cover|DONE' $$(@D)/sby.log | sed 's/^SBY [0-9:]* //' > $$(@D)/summary.txt || true; \
	echo "$$$$line" | tee $$@

endef

$(foreach proof,$(FORMAL_PROOFS),$(eval $(call formal_rule,$(proof))))

formal-results: $(formal_results)

formal-force:

# A proof in the known-failure list whose reason there begins with "undecided" is reported as known
# when it is undecided, and fails the target like any other proof on every other result
formal:
	@rm -f $(formal_results)
	@$(MAKE) --no-print-directory -f formal/formal.mk $(FORMAL_MAKE_JOBS) formal-results \
	  FORMAL_DIR=$(FORMAL_DIR) SBY=$(SBY) FORMAL_TIME_LIMIT=$(FORMAL_TIME_LIMIT) > /dev/null 2>&1 || true
	@status=0; \
	for proof in $(FORMAL_PROOFS); do \
	  name=formal_$${proof//\//_}; result=$(FORMAL_DIR)/$$name/result; \
	  line=$$(cat $$result 2> /dev/null || echo "FAIL $$name: no result"); \
	  reason=$$(awk -v name=$$name '$$1 == name { print $$2 }' $(KNOWN_FAILURES) 2> /dev/null); \
	  case "$$line" in \
	    PASS*) echo "$$line"; [ -z "$$reason" ] || echo "  listed as a known failure";; \
	    UNDECIDED*) if [ "$${reason%%:*}" = undecided ]; then echo "KNOWN $$line"; else echo "$$line"; status=1; fi;; \
	    *) echo "$$line"; status=1; [ -z "$$reason" ] || echo "  listed, but the list excuses only an undecided proof";; \
	  esac; \
	  case "$$line" in \
	    PASS*) ;; \
	    *) sed 's/^/  /' $(FORMAL_DIR)/$$name/summary.txt 2> /dev/null || true;; \
	  esac; \
	done; \
	if [ $$status -ne 0 ]; then echo "formal: FAIL"; exit 1; fi; \
	echo "formal: PASS"
