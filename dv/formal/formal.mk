# Proofs at NSYM = 4 (SymbiYosys); every task of every .sby file must pass.

FORMAL_BUILD := $(BUILD)/formal_make

.PHONY: formal

formal:
	@mkdir -p $(FORMAL_BUILD)
	@pass=0; fail=0; \
	for file in dv/formal/*.sby; do \
	  name=$$(basename $$file .sby); \
	  tasks=$$(sed -n '/^\[tasks\]/,/^\[/p' $$file | grep -v '^\[' | grep -v '^$$' | awk '{print $$1}'); \
	  [ -n "$$tasks" ] || tasks=-; \
	  for task in $$tasks; do \
	    if [ "$$task" = - ]; then label=$$name; args=""; else label=$${name}_$$task; args=$$task; fi; \
	    if (cd dv/formal && timeout 600 sby -f -d $(CURDIR)/$(FORMAL_BUILD)/$$label $$name.sby $$args) \
	       > $(FORMAL_BUILD)/$$label.log 2>&1 \
	       && grep -q "DONE (PASS" $(FORMAL_BUILD)/$$label.log; then \
	      opts=$$(sed -n '/^\[options\]/,/^\[/p' $$file | grep -E "^($$task: )?(mode|depth)" | sed "s/^$$task: //" | tr '\n' ' '); \
	      echo "PASS $$label: $$opts"; pass=$$((pass + 1)); \
	    else \
	      echo "FAIL $$label: see $(FORMAL_BUILD)/$$label.log"; fail=$$((fail + 1)); \
	    fi; \
	  done; \
	done; \
	echo "$$pass passed, $$fail failed"; [ $$fail -eq 0 ]
