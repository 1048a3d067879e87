SBY          ?= sby
FORMAL_DIR   := dv/formal
FORMAL_BUILD := $(CURDIR)/$(or $(BUILD),build)/formal

.PHONY: formal

# Every task of every .sby file runs in turn. A task passes only with status
# PASS, so a run that did not start or crashed (no status), FAIL, UNKNOWN,
# TIMEOUT and ERROR all count as failed. Each file sets its own timeout.
formal:
	@mkdir -p $(FORMAL_BUILD)
	@passed=0; failed=0; \
	for file in $(FORMAL_DIR)/*.sby; do \
	  base=$$(basename $$file .sby); \
	  tasks=$$(cd $(FORMAL_DIR) && $(SBY) --dumptasks $$base.sby); \
	  [ -n "$$tasks" ] || tasks=none; \
	  for task in $$tasks; do \
	    name=$$base; [ $$task = none ] || name=$${base}_$$task; \
	    dir=$(FORMAL_BUILD)/$$name; rm -rf $$dir; \
	    ( cd $(FORMAL_DIR) && TMPDIR=/tmp $(SBY) -f -d $$dir $$base.sby $${task#none} ) \
	      > $(FORMAL_BUILD)/$$name.log 2>&1; \
	    status=$$(cut -d' ' -f1 $$dir/status 2>/dev/null); status=$${status:-ERROR}; \
	    mode=$$(sed -n 's/^mode //p' $$dir/config.sby 2>/dev/null); \
	    depth=$$(sed -n 's/^depth //p' $$dir/config.sby 2>/dev/null); \
	    case "$$mode" in \
	      prove) how="unbounded, k-induction at depth $${depth:-20}";; \
	      cover) how="cover, every statement reached within $${depth:-20} steps";; \
	      bmc) how="bounded, depth $${depth:-20}";; \
	      *) how="not run, see $(FORMAL_BUILD)/$$name.log";; \
	    esac; \
	    printf '%-26s %-8s %s\n' "$$name" "$$status" "$$how"; \
	    if [ "$$status" = PASS ]; then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	  done; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
