# ============================================================================
# model.mk : model checking of the channel ordering and pick pipeline
# ============================================================================

MODEL_DIR   := dv/murphi
MODEL_BUILD := build/murphi
MODEL_GEN   := rumur --deadlock-detection stuck
MODEL_CC    := gcc -O2 -mcx16
MODEL_LIMIT := 300

# ============================================================================
# Counterexamples: model, switches turned off (or NAME=VALUE), expected errors
# ============================================================================
# A search on several threads may meet one of several errors first, so '+'
# separates the errors that the fault can show.
MODEL_CEX := \
  order:FENCE_AT_WINDOW:fenced.read.ahead.of.an.earlier.window.write \
  order:WRITE_WAITS_RD:read.would.return.data.newer.than.its.acceptance \
  order:DRAIN_HOLDS,WRITE_AGE_CAP:liveness.property..channel.empties..violated \
  pick:FORCE_HOLD:forced.bank.precharged.within.the.bound+oldest.request.issues.within.the.bound \
  pick:MASK_ISSUED,T_CCD_L=3:column.command.to.another.row+burst.out.of.order+read.passes.an.older.write+write.passes.an.older.read+column.command.to.a.closed.bank \
  pick:SAME_CYCLE:column.command.to.a.closed.bank \
  pick:HOLD_WRITES:PRE.ends.a.piece.in.progress+PRE.to.a.closed.bank+oldest.request.issues.within.the.bound \
  pick:AGED_READS:oldest.request.issues.within.the.bound+forced.bank.precharged.within.the.bound \
  pick:PIECE_ENDS:forced.bank.precharged.within.the.bound+oldest.request.issues.within.the.bound

.PHONY: model model-pass model-cex

model: model-pass model-cex

# Each model must finish with no error inside the time limit.
model-pass:
	@command -v rumur >/dev/null || { echo "model: rumur not installed"; exit 1; }
	@mkdir -p $(MODEL_BUILD)
	@set -e; for m in order pick; do \
	  $(MODEL_GEN) $(MODEL_DIR)/$$m.m -o $(MODEL_BUILD)/$$m.c; \
	  $(MODEL_CC) -o $(MODEL_BUILD)/$$m $(MODEL_BUILD)/$$m.c -lpthread; \
	  rc=0; timeout $(MODEL_LIMIT) $(MODEL_BUILD)/$$m > $(MODEL_BUILD)/$$m.log 2>&1 || rc=$$?; \
	  if [ $$rc -ne 0 ] || ! grep -q "No error found" $(MODEL_BUILD)/$$m.log; then \
	    echo "model $$m: FAILED (exit $$rc, see $(MODEL_BUILD)/$$m.log)"; exit 1; \
	  fi; \
	  echo "model $$m: passed, $$(grep -m1 'states,' $(MODEL_BUILD)/$$m.log | sed 's/^[[:space:]]*//')"; \
	done

# Each switch must reproduce its own counterexample, so every check can fail.
model-cex:
	@command -v rumur >/dev/null || { echo "model: rumur not installed"; exit 1; }
	@mkdir -p $(MODEL_BUILD)
	@set -e; for c in $(MODEL_CEX); do \
	  m=$${c%%:*}; rest=$${c#*:}; sw=$${rest%%:*}; want=$${rest#*:}; \
	  name=$$m-$$(echo $$sw | tr ',=' '--'); \
	  cp $(MODEL_DIR)/$$m.m $(MODEL_BUILD)/$$name.m; \
	  for s in $$(echo $$sw | tr ',' ' '); do \
	    key=$${s%%=*}; val=false; case $$s in *=*) val=$${s#*=};; esac; \
	    sed -i "s/^  $$key\( *\): [a-z0-9]*;/  $$key\1: $$val;/" $(MODEL_BUILD)/$$name.m; \
	    grep -q "^  $$key *: $$val;" $(MODEL_BUILD)/$$name.m || { echo "model $$name: $$key not found"; exit 1; }; \
	  done; \
	  $(MODEL_GEN) $(MODEL_BUILD)/$$name.m -o $(MODEL_BUILD)/$$name.c; \
	  $(MODEL_CC) -o $(MODEL_BUILD)/$$name $(MODEL_BUILD)/$$name.c -lpthread; \
	  rc=0; timeout $(MODEL_LIMIT) $(MODEL_BUILD)/$$name > $(MODEL_BUILD)/$$name.log 2>&1 || rc=$$?; \
	  if [ $$rc -eq 1 ] && grep -qE "$$(echo $$want | tr '+' '|')" $(MODEL_BUILD)/$$name.log; then \
	    echo "model $$name: counterexample found as expected"; \
	  else \
	    echo "model $$name: FAILED, expected counterexample not found (exit $$rc)"; exit 1; \
	  fi; \
	done
