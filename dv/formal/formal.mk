# =============================================================================
# formal.mk : proofs of frame order, engine bound and ownership
# =============================================================================
FORMAL_DIR     := dv/formal
FORMAL_BUILD   := $(BUILD_DIR)/formal
FORMAL_TIMEOUT ?= 1200

# Reduced sizes. The shipped package is copied with these values, so the RTL
# is read unchanged. doc/verification.rst (Section 7.2) lists which proof
# takes which copy.
FORMAL_SIZES_pkg      := SLOTS=4 SLOT_W=2 STORE_BEATS=32 STORE_W=5 MAX_BEATS=8
FORMAL_SIZES_pkg_two  := SLOTS=2 SLOT_W=1 STORE_BEATS=32 STORE_W=5 MAX_BEATS=8
FORMAL_SIZES_pkg_ring := SLOTS=4 SLOT_W=2 STORE_BEATS=8 STORE_W=3 MAX_BEATS=4
FORMAL_SIZES_pkg_syndrome := SLOTS=2 SLOT_W=1 STORE_BEATS=32 STORE_W=5 MAX_BEATS=4 MAX_PARITY=4
FORMAL_SIZES_pkg_two_rows := SLOTS=2 SLOT_W=1 STORE_BEATS=8 STORE_W=3 MAX_BEATS=4 MAX_ROWS=2
FORMAL_SIZES_pkg_three_rows := SLOTS=2 SLOT_W=1 STORE_BEATS=8 STORE_W=3 MAX_BEATS=6 MAX_ROWS=3
FORMAL_SIZES_pkg_egress := SLOTS=2 SLOT_W=1 STORE_BEATS=8 STORE_W=3 MAX_BEATS=4 STATUS_DEPTH=4
FORMAL_PKG_NAMES := pkg pkg_two pkg_ring pkg_syndrome pkg_two_rows pkg_three_rows pkg_egress
FORMAL_PKGS    := $(foreach size,$(FORMAL_PKG_NAMES),$(FORMAL_BUILD)/$(size)/tk_pkg.sv)

# Proof name, sby file, task
FORMAL_PROOFS  := store-slots:store.sby:slots store-ring:store.sby:ring \
                  store-cover:store.sby:cover \
                  engine:engine.sby:prove engine-cover:engine.sby:cover \
                  tracker-bounded:tracker.sby:bounded \
                  tracker-one:tracker.sby:bounded_one tracker-bmc:tracker.sby:bmc \
                  tracker-cover:tracker.sby:cover \
                  trial-select:trial_select.sby:prove trial-select-bound:trial_select.sby:bound \
                  trial-select-cover:trial_select.sby:cover \
                  syndrome:syndrome.sby:prove syndrome-era0:syndrome.sby:prove_era0 \
                  syndrome-bound:syndrome.sby:live_era0 syndrome-cover:syndrome.sby:cover \
                  ingress:ingress.sby:prove ingress-wide:ingress.sby:wide \
                  ingress-spare:ingress.sby:spare ingress-cover:ingress.sby:cover \
                  ingress-wide-cover:ingress.sby:wide_cover \
                  ingress-spare-cover:ingress.sby:spare_cover \
                  hdr-decoder:hdr_decoder.sby:prove hdr-decoder-cover:hdr_decoder.sby:cover \
                  root-search:root_search.sby:prove root-search-cover:root_search.sby:cover \
                  error-eval-rows:error_eval.sby:rows error-eval-verdict:error_eval.sby:verdict \
                  error-eval-cover:error_eval.sby:cover \
                  egress:egress.sby:prove egress-data:egress.sby:data egress-cover:egress.sby:cover \
                  egress-header:egress.sby:header egress-header-cover:egress.sby:header_cover
FORMAL_TARGETS := $(foreach proof,$(FORMAL_PROOFS),formal-$(word 1,$(subst :, ,$(proof))))

# The tracker's unbounded run with the decode loop, undecided within its
# time limit, runs outside CI
FORMAL_EXTRA := tracker-pdr:tracker.sby:prove

.PHONY: formal $(FORMAL_TARGETS) formal-tracker-pdr
formal: $(FORMAL_TARGETS)

$(FORMAL_BUILD)/%/tk_pkg.sv: rtl/tk_pkg.sv $(FORMAL_DIR)/reduce_pkg.py $(FORMAL_DIR)/formal.mk
	@mkdir -p $(@D)
	@python3 $(FORMAL_DIR)/reduce_pkg.py rtl/tk_pkg.sv $@ $(FORMAL_SIZES_$*)

# $(1) proof name, $(2) sby file, $(3) task
define FORMAL_RULE
formal-$(1): $(FORMAL_PKGS)
	@$$(RUN_TEST) formal-$(1) $(FORMAL_TIMEOUT) \
	  $(ROOT)/$(FORMAL_DIR)/run_proof.sh formal-$(1) $(2) $(3) $(FORMAL_BUILD)/$(1)
endef

$(foreach proof,$(FORMAL_PROOFS) $(FORMAL_EXTRA),$(eval $(call FORMAL_RULE,$(word 1,$(subst :, ,$(proof))),$(word 2,$(subst :, ,$(proof))),$(word 3,$(subst :, ,$(proof))))))

# The longest proofs by the run times of a cold CI run, which CI starts
# ahead of every other check
FORMAL_FIRST := formal-engine formal-egress-data formal-egress-cover formal-egress-header \
                formal-error-eval-rows formal-root-search formal-ingress-wide \
                formal-trial-select

.PHONY: formal-first
formal-first:
	@echo $(FORMAL_FIRST)
