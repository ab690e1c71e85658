# =============================================================================
# smoke.mk : unit tests of the ingress, store, syndrome, root search, egress,
#            encoder
# =============================================================================
SMOKE_BUILD := $(BUILD_DIR)/smoke

# $(1) target, $(2) script, $(3) time limit in seconds, $(4) script argument
define SMOKE_TEST_RULE
.PHONY: test-$(1)
TEST_TARGETS += test-$(1)
test-$(1):
	@mkdir -p $(SMOKE_BUILD)/$(1)
	@$$(RUN_TEST) test-$(1) $(3) env BUILD_DIR=$(SMOKE_BUILD)/$(1) bash $(2) $(4)
endef

$(eval $(call SMOKE_TEST_RULE,ingress,dv/unit/ingress/run.sh,900,))
$(eval $(call SMOKE_TEST_RULE,syndrome,dv/unit/syndrome/run.sh,900,))
$(eval $(call SMOKE_TEST_RULE,engine-smoke,dv/unit/engine_smoke/run.sh,600,))
$(eval $(call SMOKE_TEST_RULE,root-search,dv/unit/root_search/run.sh,600,root_search))
$(eval $(call SMOKE_TEST_RULE,eval-smoke,dv/unit/root_search/run.sh,600,error_eval))
$(eval $(call SMOKE_TEST_RULE,egress,dv/unit/egress/run.sh,900,))
$(eval $(call SMOKE_TEST_RULE,stats,dv/unit/stats/run.sh,600,))
$(eval $(call SMOKE_TEST_RULE,tracker,dv/unit/tracker/run.sh,900,))
$(eval $(call SMOKE_TEST_RULE,regs,dv/unit/regs/run.sh,900,))
$(eval $(call SMOKE_TEST_RULE,encoder-smoke,dv/unit/encoder/run.sh,1200,))
