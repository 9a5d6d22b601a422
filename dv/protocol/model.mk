# ============================================================================
# model.mk : Murphi protocol models of hx_lta and hx_dump
# ============================================================================

PROTOCOL_DIR   ?= dv/protocol
MODEL_BUILD    ?= build/protocol
MODEL_CC       ?= cc
MODEL_CFLAGS   ?= -O2 -mcx16
MODEL_TIMEOUT  ?= 300
MODEL_THREADS  ?= 2
MODEL_NAMES    ?= hx_lta_msg hx_lta_pipe hx_drain_reserve hx_subarray
MODEL_BUGS     ?= $(PROTOCOL_DIR)/model_bugs.tsv

.PHONY: protocol-models model-bugs

# ----------------------------------------------------------------------------
# Models, each within the time limit
# ----------------------------------------------------------------------------
protocol-models:
	@mkdir -p $(MODEL_BUILD)
	@status=0; \
	for name in $(MODEL_NAMES); do \
	  rumur --threads $(MODEL_THREADS) --output $(MODEL_BUILD)/$$name.c $(PROTOCOL_DIR)/$$name.m || exit 1; \
	  $(MODEL_CC) $(MODEL_CFLAGS) -o $(MODEL_BUILD)/$$name $(MODEL_BUILD)/$$name.c -lpthread || exit 1; \
	  start=$$(date +%s); rc=0; \
	  timeout $(MODEL_TIMEOUT) $(MODEL_BUILD)/$$name > $(MODEL_BUILD)/$$name.log 2>&1 || rc=$$?; \
	  end=$$(date +%s); \
	  states=$$(sed -n 's/^[[:space:]]*\([0-9]*\) states,.*/\1/p' $(MODEL_BUILD)/$$name.log); \
	  if [ $$rc -eq 0 ] && grep -q "No error found" $(MODEL_BUILD)/$$name.log; then \
	    echo "PASS $$name: $$states states in $$((end - start)) s"; \
	  elif [ $$rc -eq 124 ]; then \
	    echo "FAIL $$name: past $(MODEL_TIMEOUT) s"; status=1; \
	  else \
	    echo "FAIL $$name (exit $$rc), see $(MODEL_BUILD)/$$name.log"; status=1; \
	  fi; \
	done; \
	exit $$status

# ----------------------------------------------------------------------------
# Deliberate test bugs, each on a copy of its model
# ----------------------------------------------------------------------------
model-bugs:
	@mkdir -p $(MODEL_BUILD)/bugs
	@status=0; \
	tab=$$(printf '\t'); \
	while IFS="$$tab" read -r name model expected script; do \
	  case "$$name" in ''|'#'*) continue ;; esac; \
	  copy=$(MODEL_BUILD)/bugs/$$name; \
	  sed "$$script" $(PROTOCOL_DIR)/$$model.m > $$copy.m; \
	  if cmp -s $$copy.m $(PROTOCOL_DIR)/$$model.m; then \
	    echo "FAIL $$name: sed script changed nothing"; status=1; continue; \
	  fi; \
	  if ! rumur --threads $(MODEL_THREADS) --output $$copy.c $$copy.m > $$copy.log 2>&1 || \
	     ! $(MODEL_CC) $(MODEL_CFLAGS) -o $$copy $$copy.c -lpthread >> $$copy.log 2>&1; then \
	    echo "FAIL $$name: copy does not build"; status=1; continue; \
	  fi; \
	  rc=0; \
	  timeout $(MODEL_TIMEOUT) $$copy >> $$copy.log 2>&1 || rc=$$?; \
	  what=$$(grep -m1 -E "Assertion failed|invariant .* failed|liveness .* failed|deadlock|out-of-range value" $$copy.log | sed 's/^[[:space:]]*//' || true); \
	  if [ $$rc -eq 1 ] && [ -n "$$what" ]; then result=caught; else result=missed; fi; \
	  if [ "$$result" = "$$expected" ]; then tag=OK; else tag=UNEXPECTED; status=1; fi; \
	  echo "$$tag $$name: $$result (exit $$rc) $$what"; \
	done < $(MODEL_BUGS); \
	exit $$status
