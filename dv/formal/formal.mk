# Formal proofs on the reduced build. The target fails unless every proof ends PASS.

FORMAL_BUILD  := $(BUILD_DIR)/formal
FORMAL_SBY    ?= sby
FORMAL_JOBS   ?= 2
FORMAL_PROOFS := tracker_retire dir_exclusive hazard_head sync_table hazard_grant

.PHONY: formal

# the proof file lists, with the build's paths made absolute
$(FORMAL_BUILD)/%_files.f: dv/formal/%.f rtl/lhn_rtl.f
	mkdir -p $(FORMAL_BUILD)
	{ grep -v '^-f' $<; cat rtl/lhn_rtl.f; } | sed 's|^|$(CURDIR)/|' > $@

# The sync unit is not in the builds yet, so its proof reads its own file list
$(FORMAL_BUILD)/lhn_sync_formal_files.f: dv/formal/lhn_sync_formal.f rtl/sync/sync.f
	mkdir -p $(FORMAL_BUILD)
	{ grep -v '^-f' $<; cat rtl/sync/sync.f; } | sed 's|^|$(CURDIR)/|' > $@

# Two proofs run at once; a k-induction proof runs two solvers.
formal: $(FORMAL_BUILD)/lhn_formal_files.f $(FORMAL_BUILD)/lhn_hazard_formal_files.f \
  $(FORMAL_BUILD)/lhn_sync_formal_files.f
	@printf '%s\n' $(FORMAL_PROOFS) | xargs -P $(FORMAL_JOBS) -I{} sh -c \
	  '$(FORMAL_SBY) -f -d $(FORMAL_BUILD)/{} dv/formal/{}.sby > $(FORMAL_BUILD)/{}.log 2>&1; \
	   echo "formal {}: $$(cat $(FORMAL_BUILD)/{}/status 2>/dev/null || echo ERROR)"'
	@fail=0; for p in $(FORMAL_PROOFS); do \
	  read -r result rest < $(FORMAL_BUILD)/$$p/status 2>/dev/null || result=ERROR; \
	  [ "$$result" = PASS ] || { echo "formal $$p failed: $$result"; fail=1; }; \
	done; [ $$fail = 0 ] && echo "formal passed"
