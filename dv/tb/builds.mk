# The lhn128 and layout builds of the top-level testbench, each in its own folder

TB_BUILD_NAMES := lhn128 layout
TB_FILELIST_lhn128 := rtl/lhn128.f
TB_FILELIST_layout := rtl/lhn_layout.f
TB_DEFINE_lhn128 := LHN_BUILD_LHN128
TB_DEFINE_layout := LHN_BUILD_LAYOUT
TB_SRCS_lhn128 := $(TB_SRCS) $(TB_DIR)/tests_lhn128.cpp
TB_SRCS_layout := $(TB_SRCS) $(TB_DIR)/tests_layout.cpp

.PHONY: $(addprefix test-top-,$(TB_BUILD_NAMES)) $(addprefix test-top-sim-,$(TB_BUILD_NAMES)) \
  $(addprefix test-top-cov-,$(TB_BUILD_NAMES))

# The lhn36 options with the build's file list swapped in and its define added.
# $(1) is the build name.
define TB_BUILD_RULES
$(TB_BUILD)/$(1)/obj/Vlhn_top: $(TB_DEPS) $$(TB_SRCS_$(1)) $(TB_DIR)/builds.mk
	mkdir -p $(TB_BUILD)/$(1)/obj
	$(VERILATOR) $(subst -f $(TB_FILELIST),-f $(TB_FILELIST_$(1)),$(TB_VFLAGS)) \
	  -CFLAGS -D$(TB_DEFINE_$(1)) --Mdir $(TB_BUILD)/$(1)/obj $$(abspath $$(TB_SRCS_$(1)))
	$(MAKE) $(TB_COMPILE_FLAGS) -C $(TB_BUILD)/$(1)/obj $(TB_OPT_VARS) > $(TB_BUILD)/$(1)/obj/compile.log 2>&1 $$(call TB_COMPILE_FAILED,$(TB_BUILD)/$(1)/obj)

test-top-$(1): $(TB_BUILD)/$(1)/obj/Vlhn_top
	$(TB_RUN) --bin $$< --logs $(TB_BUILD)/$(1)/logs

$(TB_BUILD)/$(1)/sim_obj/Vlhn_top: $(TB_DEPS) $$(TB_SRCS_$(1)) $(TB_DIR)/builds.mk
	mkdir -p $(TB_BUILD)/$(1)/sim_obj
	$(SIM_VERILATE) $(subst -f $(TB_FILELIST),-f $(TB_FILELIST_$(1)),$(TB_VFLAGS)) --build --build-jobs $(TB_JOBS) \
	  -CFLAGS -D$(TB_DEFINE_$(1)) --Mdir $(TB_BUILD)/$(1)/sim_obj $$(abspath $$(TB_SRCS_$(1)))

test-top-sim-$(1): $(TB_BUILD)/$(1)/sim_obj/Vlhn_top
	$(TB_RUN) --bin $$< --logs $(TB_BUILD)/$(1)/sim_logs

$(TB_BUILD)/$(1)/cov_obj/Vlhn_top: $(TB_DEPS) $$(TB_SRCS_$(1)) $(TB_DIR)/builds.mk
	mkdir -p $(TB_BUILD)/$(1)/cov_obj
	$(VERILATOR) $(subst -f $(TB_FILELIST),-f $(TB_FILELIST_$(1)),$(TB_VFLAGS)) $(TB_COV_VFLAGS) \
	  -CFLAGS -D$(TB_DEFINE_$(1)) --Mdir $(TB_BUILD)/$(1)/cov_obj $$(abspath $$(TB_SRCS_$(1)))
	$(MAKE) $(TB_COMPILE_FLAGS) -C $(TB_BUILD)/$(1)/cov_obj $(TB_COV_OPT_VARS) > $(TB_BUILD)/$(1)/cov_obj/compile.log 2>&1 $$(call TB_COMPILE_FAILED,$(TB_BUILD)/$(1)/cov_obj)

# the suite with line and branch counters, one coverage file per test
test-top-cov-$(1): $(TB_BUILD)/$(1)/cov_obj/Vlhn_top
	rm -rf $(TB_BUILD)/$(1)/cov
	mkdir -p $(TB_BUILD)/$(1)/cov
	$(TB_RUN) --timeout $(TB_COV_TIMEOUT) --bin $$< --logs $(TB_BUILD)/$(1)/logs \
	  +verilator+coverage+file+$(abspath $(TB_BUILD))/$(1)/cov/{name}.dat
endef

$(foreach build,$(TB_BUILD_NAMES),$(eval $(call TB_BUILD_RULES,$(build))))
