# PROTOCOL MODELS
RUMUR ?= rumur
MODEL_CC ?= cc
MODEL_CFLAGS := -O2 -mcx16
MODEL_TIMEOUT := 300
MODEL_DIR := $(BUILD)/model

.PHONY: model-write-path model-write-path-progress model-membership model-rules
.PHONY: model-write-path-groups model-write-path-groups-restart
.PHONY: model-t2-ordering model-t2-ordering-groups model-t2-ordering-restart
model: model-write-path model-write-path-progress model-membership model-write-path-groups
model: model-write-path-groups-restart model-t2-ordering model-t2-ordering-groups
model: model-t2-ordering-restart model-rules

# The safety run drops the liveness property, whose pass alone takes minutes at full size.
# Progress is checked on its own at two bursts.
$(MODEL_DIR)/write_path.m: dv/model/write_path.m
	@mkdir -p $(@D)
	sed '/^liveness/,/;$$/d' $< > $@

$(MODEL_DIR)/write_path_progress.m: dv/model/write_path.m
	@mkdir -p $(@D)
	sed -e 's/^  NumBursts: 3;/  NumBursts: 2;/' -e 's/^  CheckProgress: false;/  CheckProgress: true;/' $< > $@
	grep -q '^  NumBursts: 2;' $@
	grep -q '^  CheckProgress: true;' $@

$(MODEL_DIR)/membership.m: dv/model/membership.m
	@mkdir -p $(@D)
	cp $< $@

$(MODEL_DIR)/write_path_groups.m: dv/model/write_path_groups.m
	@mkdir -p $(@D)
	cp $< $@

# The restart run leaves out the write-back, which a restart does not touch.
$(MODEL_DIR)/write_path_groups_restart.m: dv/model/write_path_groups.m
	@mkdir -p $(@D)
	sed -e 's/^  CheckRestart: false;/  CheckRestart: true;/' -e 's/^  NumWritebacks: 1;/  NumWritebacks: 0;/' $< > $@
	grep -q '^  CheckRestart: true;' $@
	grep -q '^  NumWritebacks: 0;' $@

$(MODEL_DIR)/t2_ordering.m: dv/model/t2_ordering.m
	@mkdir -p $(@D)
	cp $< $@

# The group run writes both words in every order, with no reads and no write-back. The
# restart run leaves out the write-back.
$(MODEL_DIR)/t2_ordering_groups.m: dv/model/t2_ordering.m
	@mkdir -p $(@D)
	sed -e 's/^  CrossWords: false;/  CrossWords: true;/' -e 's/^  NumReads: 1;/  NumReads: 0;/' \
	  -e 's/^  NumWritebacks: 1;/  NumWritebacks: 0;/' $< > $@
	grep -q '^  CrossWords: true;' $@
	grep -q '^  NumReads: 0;' $@
	grep -q '^  NumWritebacks: 0;' $@

$(MODEL_DIR)/t2_ordering_restart.m: dv/model/t2_ordering.m
	@mkdir -p $(@D)
	sed -e 's/^  CheckRestart: false;/  CheckRestart: true;/' -e 's/^  NumWritebacks: 1;/  NumWritebacks: 0;/' $< > $@
	grep -q '^  CheckRestart: true;' $@
	grep -q '^  NumWritebacks: 0;' $@

$(MODEL_DIR)/%.c: $(MODEL_DIR)/%.m
	$(RUMUR) --deadlock-detection stuttering --output $@ $<

# The finished state of the group model stutters, so a hang is found by the liveness
# property instead.
GROUPS_RUMUR_FLAGS := --deadlock-detection off
$(MODEL_DIR)/write_path_groups.c $(MODEL_DIR)/write_path_groups_restart.c: $(MODEL_DIR)/%.c: $(MODEL_DIR)/%.m
	$(RUMUR) $(GROUPS_RUMUR_FLAGS) --output $@ $<

# The tier-2 model checks a hang by assertion, so a state with no rule enabled is the
# only deadlock left to find.
T2_RUMUR_FLAGS := --deadlock-detection stuck --threads $(NPROC)
T2_MODELS := $(addprefix $(MODEL_DIR)/,t2_ordering.c t2_ordering_groups.c t2_ordering_restart.c)
$(T2_MODELS): $(MODEL_DIR)/%.c: $(MODEL_DIR)/%.m
	$(RUMUR) $(T2_RUMUR_FLAGS) --output $@ $<

$(MODEL_DIR)/%.bin: $(MODEL_DIR)/%.c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

# A run passes only when the verifier exits cleanly, in time, and reports no error.
define run_model
	@echo "model: $(1)"
	@timeout $(MODEL_TIMEOUT) $(MODEL_DIR)/$(1).bin > $(MODEL_DIR)/$(1).log 2>&1; \
	status=$$?; \
	grep -h 'No error found\|failed' $(MODEL_DIR)/$(1).log; \
	grep 'states, .* rules fired' $(MODEL_DIR)/$(1).log; \
	if [ $$status -ne 0 ]; then echo "model: $(1) failed with status $$status, see $(MODEL_DIR)/$(1).log"; exit 1; fi; \
	grep -q 'No error found' $(MODEL_DIR)/$(1).log || { echo "model: $(1) did not finish"; exit 1; }
endef

model-write-path: $(MODEL_DIR)/write_path.bin
	$(call run_model,write_path)

model-write-path-progress: $(MODEL_DIR)/write_path_progress.bin
	$(call run_model,write_path_progress)

model-membership: $(MODEL_DIR)/membership.bin
	$(call run_model,membership)

model-write-path-groups: $(MODEL_DIR)/write_path_groups.bin
	$(call run_model,write_path_groups)

model-write-path-groups-restart: $(MODEL_DIR)/write_path_groups_restart.bin
	$(call run_model,write_path_groups_restart)

model-t2-ordering: $(MODEL_DIR)/t2_ordering.bin
	$(call run_model,t2_ordering)

model-t2-ordering-groups: $(MODEL_DIR)/t2_ordering_groups.bin
	$(call run_model,t2_ordering_groups)

model-t2-ordering-restart: $(MODEL_DIR)/t2_ordering_restart.bin
	$(call run_model,t2_ordering_restart)

# Each rule under test, set to false, must bring back its failing case. The search runs
# on several threads, so a run that can fail in two ways names both.
define check_rule
	@echo "model: $(1) without $(2)"
	@mkdir -p $(MODEL_DIR)/rules
	@sed 's/^  $(2): true;/  $(2): false;/' dv/model/$(1).m > $(MODEL_DIR)/rules/$(1)_$(2).m
	@grep -q '^  $(2): false;' $(MODEL_DIR)/rules/$(1)_$(2).m
	@$(RUMUR) $(4) --output $(MODEL_DIR)/rules/$(1)_$(2).c $(MODEL_DIR)/rules/$(1)_$(2).m
	@$(MODEL_CC) $(MODEL_CFLAGS) -o $(MODEL_DIR)/rules/$(1)_$(2).bin $(MODEL_DIR)/rules/$(1)_$(2).c -lpthread
	@timeout $(MODEL_TIMEOUT) $(MODEL_DIR)/rules/$(1)_$(2).bin > $(MODEL_DIR)/rules/$(1)_$(2).log 2>&1; \
	status=$$?; \
	if [ $$status -ne 1 ] || ! grep -q '$(3)' $(MODEL_DIR)/rules/$(1)_$(2).log; then \
	  echo "model: $(1) without $(2) did not fail with '$(3)'"; exit 1; fi
endef

# The same check for a run of the tier-2 model, taken from its prepared copy.
define check_t2_rule
	@echo "model: $(1) without $(2)"
	@mkdir -p $(MODEL_DIR)/rules
	@sed 's/^  $(2): true;/  $(2): false;/' $(MODEL_DIR)/$(1).m > $(MODEL_DIR)/rules/$(1)_$(2).m
	@grep -q '^  $(2): false;' $(MODEL_DIR)/rules/$(1)_$(2).m
	@$(RUMUR) $(T2_RUMUR_FLAGS) --output $(MODEL_DIR)/rules/$(1)_$(2).c $(MODEL_DIR)/rules/$(1)_$(2).m
	@$(MODEL_CC) $(MODEL_CFLAGS) -o $(MODEL_DIR)/rules/$(1)_$(2).bin $(MODEL_DIR)/rules/$(1)_$(2).c -lpthread
	@timeout $(MODEL_TIMEOUT) $(MODEL_DIR)/rules/$(1)_$(2).bin > $(MODEL_DIR)/rules/$(1)_$(2).log 2>&1; \
	status=$$?; \
	if [ $$status -ne 1 ] || ! grep -q '$(3)' $(MODEL_DIR)/rules/$(1)_$(2).log; then \
	  echo "model: $(1) without $(2) did not fail with '$(3)'"; exit 1; fi
endef

T2_RULE_SOURCES := $(addprefix $(MODEL_DIR)/,t2_ordering.m t2_ordering_groups.m t2_ordering_restart.m)

model-rules: $(T2_RULE_SOURCES)
	$(call check_rule,write_path,RmwAddressCheck,out of AXI order\|lost an earlier write)
	$(call check_rule,write_path,DropSameSlot,write-back would overwrite newer data)
	$(call check_rule,write_path,SuppressUncorr,write-back would overwrite newer data)
	$(call check_rule,write_path,ConsecutiveWords,write queue overflow)
	$(call check_rule,membership,MajorityVote,did not start a pass)
	$(call check_rule,membership,AdoptThenApply,agree on mask)
	$(call check_rule,membership,HoldForRotation,empty report copy)
	$(call check_rule,write_path_groups,InFlightFromQueue,lands on a later write,$(GROUPS_RUMUR_FLAGS))
	$(call check_rule,write_path_groups,PushWaitsForRmw,lands on a later write,$(GROUPS_RUMUR_FLAGS))
	$(call check_rule,write_path_groups,RmwWaitsForPush,every write is queued or retired. violated,$(GROUPS_RUMUR_FLAGS))
	$(call check_rule,write_path_groups,RmwWaitsForRmw,every write is queued or retired. violated,$(GROUPS_RUMUR_FLAGS))
	$(call check_rule,write_path_groups,CheckBeforePort,every write is queued or retired. violated,$(GROUPS_RUMUR_FLAGS))
	$(call check_rule,write_path_groups,DropFromLookup,write-back would overwrite newer data,$(GROUPS_RUMUR_FLAGS))
	$(call check_t2_rule,t2_ordering,LookupBeforeIssue,read share depends on DRAM service order)
	$(call check_t2_rule,t2_ordering,SnoopUntilLaunch,read share depends on DRAM service order)
	$(call check_t2_rule,t2_ordering,LeaveAfterB,read share depends on DRAM service order)
	$(call check_t2_rule,t2_ordering,OneWriteId,writes to one word reach DRAM out of push order)
	$(call check_t2_rule,t2_ordering,DropUntilPush,write-back would overwrite newer data)
	$(call check_t2_rule,t2_ordering,PushWaitsForRmw,lands on a later write)
	$(call check_t2_rule,t2_ordering,RmwWaitsForRmw,writes stop with every request offered)
	$(call check_t2_rule,t2_ordering_groups,RmwWaitsForPush,writes stop with every request offered)
	$(call check_t2_rule,t2_ordering_groups,CheckBeforePort,writes stop with every request offered)
	$(call check_t2_rule,t2_ordering_restart,KeepBuffer,read share depends on DRAM service order)
	$(call check_t2_rule,t2_ordering_restart,RestartTag,read share depends on DRAM service order)
