# FORMAL PROOFS
# Each folder of dv/formal holds one proof: its wrapper with the helper registers and NAME.sby.
# A proof passes only when every task of it is proved. A failing, undecided or timed-out proof,
# or a missing solver, fails the target.
SBY ?= sby
FORMAL_TIMEOUT ?= 600
FORMAL_PROOFS := $(sort $(notdir $(patsubst %/,%,$(dir $(wildcard dv/formal/*/*.sby)))))
FORMAL_RESULTS := $(FORMAL_PROOFS:%=$(BUILD)/formal/%.result)

$(BUILD)/formal/%.result: FORCE
	@mkdir -p $(@D)
	@start=$$(date +%s); status=0; \
	timeout $(FORMAL_TIMEOUT) $(SBY) -f --prefix $(@D)/$* dv/formal/$*/$*.sby \
	  > $(@D)/$*.log 2>&1 || status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	if [ $$status -eq 124 ]; then \
	  echo "TIMEOUT $* (after $(FORMAL_TIMEOUT) s, see $(@D)/$*.log)" > $@; \
	elif [ $$status -eq 0 ] && grep -q 'DONE (PASS' $(@D)/$*.log \
	    && ! grep -q -E 'DONE \((FAIL|UNKNOWN|ERROR|TIMEOUT)' $(@D)/$*.log; then \
	  echo "PASS $* ($$seconds s)" > $@; \
	else \
	  echo "FAIL $* (exit $$status, see $(@D)/$*.log)" > $@; \
	fi

formal:
	@command -v $(SBY) > /dev/null || { echo "missing tool: $(SBY)"; exit 1; }
	@test -n "$(FORMAL_PROOFS)" || { echo "no proofs in dv/formal"; exit 1; }
	@rm -f $(FORMAL_RESULTS) $(BUILD)/formal/summary.txt
	@$(MAKE) -j $(JOBS) $(FORMAL_RESULTS)
	@cat $(FORMAL_RESULTS)
	@passed=$$(cat $(FORMAL_RESULTS) | grep -c '^PASS' || true); \
	failed=$$(cat $(FORMAL_RESULTS) | grep -c -v '^PASS' || true); \
	echo "$$passed passed, $$failed failed" | tee $(BUILD)/formal/summary.txt; \
	test "$$failed" -eq 0 -a "$$passed" -gt 0
