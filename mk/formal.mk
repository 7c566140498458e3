# FORMAL
# Every task of every formal/<unit>/<name>.sby runs at once in $(BUILD)/formal/<name>[_<task>].
# A setup lists its [files] relative to the repository root or to its own folder, so each run
# starts in whichever of the two holds every listed file.
FORMAL_SBY      = $(sort $(wildcard formal/*/*.sby))
FORMAL_DIR      = $(BUILD)/formal
# The replay induction and the two bounded replay runs take four to five minutes each on an idle
# machine and twice that under load. Beside the suite on a machine shared with other runs, the
# controller proof once needed more than fifteen minutes, so each task gets thirty.
FORMAL_TIMEOUT ?= 1800
FORMAL_TOOLS    = sby yosys yosys-abc yosys-smtbmc yices-smt2 bitwuzla boolector timeout

.PHONY: formal

formal:
	@missing=""; \
	for tool in $(FORMAL_TOOLS); do command -v $$tool > /dev/null || missing="$$missing $$tool"; done; \
	if [ -n "$$missing" ]; then echo "FAIL formal: not found:$$missing"; exit 1; fi
	@if [ -z "$(FORMAL_SBY)" ]; then echo "FAIL formal: no formal/*/*.sby"; exit 1; fi
	@mkdir -p $(FORMAL_DIR) && rm -f $(FORMAL_DIR)/*.job $(FORMAL_DIR)/*.rc $(FORMAL_DIR)/*.log

# LAUNCH
# sby -f replaces each work folder. A run still going at FORMAL_TIMEOUT is stopped and fails.
	@root=$$(pwd); out=$(abspath $(FORMAL_DIR)); \
	for sby in $(FORMAL_SBY); do \
	  name=$$(basename $$sby .sby); \
	  tasks=$$(sby --dumptasks $$sby); \
	  base=$$root; \
	  for file in $$(sby --dumpfiles $$sby $$tasks); do \
	    [ -e "$$file" ] || base=$$root/$$(dirname $$sby); \
	  done; \
	  for task in $${tasks:--}; do \
	    if [ "$$task" = - ]; then id=$$name; task=""; else id=$${name}_$$task; fi; \
	    echo "$$sby $$task" > $$out/$$id.job; \
	    ( start=$$(date +%s); cd $$base; \
	      timeout -k 20 $(FORMAL_TIMEOUT) sby -f -d $$out/$$id $$root/$$sby $$task > $$out/$$id.log 2>&1; \
	      echo "$$? $$(( $$(date +%s) - start ))" > $$out/$$id.rc ) & \
	  done; \
	done; \
	wait

# ONE LINE PER PROOF
# A proof passes only when sby says PASS and at least one property was read, because a
# define that drops the assertion block would otherwise pass with nothing to prove.
	@out=$(FORMAL_DIR); fail=0; \
	for job in $$out/*.job; do \
	  id=$$(basename $$job .job); set -- $$(cat $$job); sby=$$1; task=$$2; \
	  cfg=$$(sby --dumpcfg $$sby $$task); \
	  mode=$$(echo "$$cfg" | awk '/^\[/ { s = $$0 } s == "[options]" && $$1 == "mode" { print $$2 }'); \
	  depth=$$(echo "$$cfg" | awk '/^\[/ { s = $$0 } s == "[options]" && $$1 == "depth" { print $$2 }'); \
	  engine=$$(echo "$$cfg" | awk '/^\[/ { s = $$0; next } s == "[engines]" && NF { print; exit }'); \
	  set -- $$(cat $$out/$$id.rc); rc=$$1; secs=$$2; \
	  result=$$(cut -d' ' -f1 $$out/$$id/status 2>/dev/null); \
	  [ -n "$$result" ] || result=ERROR; \
	  [ $$rc -eq 124 ] || [ $$rc -eq 137 ] && result=TIMEOUT; \
	  props=$$(sby --status --statusfmt csv $$out/$$id 2>/dev/null); \
	  asserts=$$(echo "$$props" | grep -c ',ASSERT,'); \
	  covers=$$(echo "$$props" | grep -c ',COVER,'); \
	  count=$$asserts; what="$$asserts assertions"; \
	  case "$$mode" in \
	    prove) case "$$engine" in abc*) bound="unbounded"; ;; *) bound="k-induction depth $${depth:-20}"; ;; esac; ;; \
	    bmc) bound="bounded to depth $${depth:-20}"; ;; \
	    cover) bound="covers within depth $${depth:-20}"; count=$$covers; what="$$covers cover statements"; ;; \
	    *) bound="depth $${depth:-20}"; ;; \
	  esac; \
	  if [ "$$result" = PASS ] && [ $$count -eq 0 ]; then result=EMPTY; fi; \
	  printf '%-8s %-14s %-6s %-17s %-24s %-20s %4s s\n' \
	    "$$result" $$id "$$mode" "$$engine" "$$bound" "$$what" $$secs; \
	  if [ "$$result" = TIMEOUT ]; then \
	    fail=1; echo "    no result within $(FORMAL_TIMEOUT) s, see $$out/$$id.log"; \
	  elif [ "$$result" != PASS ]; then \
	    fail=1; grep -E 'summary: +(failed|unreached|fv_|engine)|ERROR' $$out/$$id.log | tail -6 | \
	      sed 's/^.*summary: */    /; s/^SBY .*\] */    /'; \
	  fi; \
	done; \
	[ $$fail -eq 0 ]
