# Protocol models

MODEL_DIR ?= build/model
MODEL_TIMEOUT ?= 1800
RUMUR ?= rumur
MODEL_CC ?= cc

MODEL_RUNS := msg_delete msg_evict msg_cluster pipe

# Each run is one model file with some of its constants replaced
MODEL_msg_delete_SOURCE := model/kls_msg.m
MODEL_msg_delete_EDIT :=
MODEL_msg_evict_SOURCE := model/kls_msg.m
MODEL_msg_evict_EDIT := -e 's/^  WayCount: .*/  WayCount: 1;/' \
                  -e 's/^  DeletedWay: .*/  DeletedWay: 0;/' \
                  -e 's/^  Deletion: .*/  Deletion: false;/' \
                  -e 's/^  PoolErrors: .*/  PoolErrors: true;/' \
                  -e 's/^  InFlight: .*/  InFlight: 3;/' \
                  -e 's/^  RequestBudget: .*/  RequestBudget: 6;/'
MODEL_msg_cluster_SOURCE := model/kls_msg.m
MODEL_msg_cluster_EDIT := -e 's/^  WayCount: .*/  WayCount: 1;/' \
                    -e 's/^  DeletedWay: .*/  DeletedWay: 0;/' \
                    -e 's/^  Deletion: .*/  Deletion: false;/' \
                    -e 's/^  PoolQuota: .*/  PoolQuota: 0;/' \
                    -e 's/^  InFlight: .*/  InFlight: 3;/' \
                    -e 's/^  RequestBudget: .*/  RequestBudget: 6;/'
MODEL_pipe_SOURCE := model/kls_pipe.m
MODEL_pipe_EDIT :=

.PHONY: model $(MODEL_RUNS:%=model-%)

model: $(MODEL_RUNS:%=model-%)

$(MODEL_RUNS:%=model-%): model-%:
	@mkdir -p $(MODEL_DIR)
	@command -v $(RUMUR) > /dev/null || { echo "model $*: rumur not found"; exit 1; }
	@echo "model $*: generating verifier from $(MODEL_$*_SOURCE)"
	@sed $(if $(strip $(MODEL_$*_EDIT)),$(MODEL_$*_EDIT),-e '') $(MODEL_$*_SOURCE) > $(MODEL_DIR)/$*.m
	@$(RUMUR) --pack-state off --output $(MODEL_DIR)/$*.c $(MODEL_DIR)/$*.m
	@echo "model $*: compiling"
	@$(MODEL_CC) -O2 -mcx16 -o $(MODEL_DIR)/$* $(MODEL_DIR)/$*.c -lpthread
	@echo "model $*: checking (log in $(MODEL_DIR)/$*.log)"
	@start=$$(date +%s); \
	status=0; \
	timeout $(MODEL_TIMEOUT) $(MODEL_DIR)/$* > $(MODEL_DIR)/$*.log 2>&1 || status=$$?; \
	end=$$(date +%s); \
	summary=$$(grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' $(MODEL_DIR)/$*.log | tail -n 1 | sed 's/^[[:space:]]*//' || true); \
	echo "model $*: exit $$status after $$((end - start)) s, $$summary"; \
	if [ $$status -eq 124 ]; then echo "model $*: FAIL, no result within $(MODEL_TIMEOUT) s"; exit 1; fi; \
	if [ $$status -ne 0 ] || ! grep -q 'No error found' $(MODEL_DIR)/$*.log; then \
	  grep -A 2 'error trace for the error' $(MODEL_DIR)/$*.log | grep -v 'error trace' | grep . | head -n 5 || true; \
	  grep -E 'not hit' $(MODEL_DIR)/$*.log | head -n 20 || true; \
	  echo "model $*: FAIL"; exit 1; \
	fi; \
	echo "model $*: PASS"

# Planted faults. Each is a deliberate test bug applied by sed to a copy of a
# model in the build folder, and its run must fail with one of the messages given.

MODEL_MUTANTS := ack_from_any_core upgrade_on_cluster_bit \
                 writeback_from_any_holder no_same_line_link \
                 bypass_three_cycles match_kept_after_retire

MODEL_MUTANT_ack_from_any_core_BASE := msg_cluster
MODEL_MUTANT_ack_from_any_core_EDIT := -e 's/^  return tags\[w\]\.mode = DirOwner & tags\[w\]\.owner = c;$$/  return true;/' \
  -e '/-- a core that has answered the pull no longer holds the line/,+4{/line\.state := I;/d;/undefine line\.data;/d;}'
MODEL_MUTANT_ack_from_any_core_EXPECT := carried stale data|holds the latest data|dirty victim without a writeback entry

MODEL_MUTANT_upgrade_on_cluster_bit_BASE := msg_cluster
MODEL_MUTANT_upgrade_on_cluster_bit_EDIT := -e 's/^          tr\.exact := (tag\.mode = DirOwner/          tr.exact := Covers(w, tr.core) | (tag.mode = DirOwner/'
MODEL_MUTANT_upgrade_on_cluster_bit_EXPECT := upgrade completion reached a core that lost its copy

MODEL_MUTANT_writeback_from_any_holder_BASE := msg_cluster
MODEL_MUTANT_writeback_from_any_holder_EDIT := -e 's/^          if tag\.mode = DirOwner \& tag\.owner = tr\.core then$$/          if Covers(w, tr.core) then/'
MODEL_MUTANT_writeback_from_any_holder_EXPECT := the directory covers every holder

MODEL_MUTANT_no_same_line_link_BASE := msg_cluster
MODEL_MUTANT_no_same_line_link_EDIT := -e 's/^        if Active(u) \& trackers\[u\]\.addr = r\.addr \& IsTail(u) then$$/        if false then/'
MODEL_MUTANT_no_same_line_link_EXPECT := took effect ahead of an older one

MODEL_MUTANT_bypass_three_cycles_BASE := pipe
MODEL_MUTANT_bypass_three_cycles_EDIT := -e 's/^  BypassDepth: 4;/  BypassDepth: 3;/'
MODEL_MUTANT_bypass_three_cycles_EXPECT := allocation picked a deleted way|the directory covers every holder

MODEL_MUTANT_match_kept_after_retire_BASE := pipe
MODEL_MUTANT_match_kept_after_retire_EDIT := -e 's/^      pipe\[s\]\.victimMatch\[r\] := false;/      pipe[s].victimMatch[r] := pipe[s].victimMatch[r];/'
MODEL_MUTANT_match_kept_after_retire_EXPECT := deadlock

.PHONY: model-mutants $(MODEL_MUTANTS:%=model-mutant-%)

model-mutants: $(MODEL_MUTANTS:%=model-mutant-%)

$(MODEL_MUTANTS:%=model-mutant-%): model-mutant-%:
	@mkdir -p $(MODEL_DIR)
	@echo "mutant $*: planting in a copy of $(MODEL_$(MODEL_MUTANT_$*_BASE)_SOURCE)"
	@sed $(if $(strip $(MODEL_$(MODEL_MUTANT_$*_BASE)_EDIT)),$(MODEL_$(MODEL_MUTANT_$*_BASE)_EDIT),-e '') $(MODEL_$(MODEL_MUTANT_$*_BASE)_SOURCE) > $(MODEL_DIR)/mutant_$*.base.m
	@sed $(MODEL_MUTANT_$*_EDIT) $(MODEL_DIR)/mutant_$*.base.m > $(MODEL_DIR)/mutant_$*.m
	@if cmp -s $(MODEL_DIR)/mutant_$*.base.m $(MODEL_DIR)/mutant_$*.m; then echo "mutant $*: FAIL, edit did not apply"; exit 1; fi
	@$(RUMUR) --pack-state off --output $(MODEL_DIR)/mutant_$*.c $(MODEL_DIR)/mutant_$*.m
	@$(MODEL_CC) -O2 -mcx16 -o $(MODEL_DIR)/mutant_$* $(MODEL_DIR)/mutant_$*.c -lpthread
	@status=0; \
	timeout $(MODEL_TIMEOUT) $(MODEL_DIR)/mutant_$* > $(MODEL_DIR)/mutant_$*.log 2>&1 || status=$$?; \
	if [ $$status -ne 0 ] && [ $$status -ne 124 ] && grep -qE '$(MODEL_MUTANT_$*_EXPECT)' $(MODEL_DIR)/mutant_$*.log; then \
	  echo "mutant $*: killed ($(MODEL_MUTANT_$*_EXPECT))"; \
	else \
	  echo "mutant $*: FAIL, exit $$status without '$(MODEL_MUTANT_$*_EXPECT)'"; exit 1; \
	fi
