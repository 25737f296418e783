FORMAL_MK := $(abspath $(lastword $(MAKEFILE_LIST)))
FORMAL_DIR := $(dir $(FORMAL_MK))
FORMAL_BUILD = $(abspath $(BUILD_DIR))/formal
SBY ?= sby

# Each run is a .sby file in this folder, with its task after an underscore.
# A run that exceeds FORMAL_TIMEOUT seconds is killed and fails the target.
FORMAL_RUNS := rob_trx rob_rx2 rob_fh disp_trx disp_rx2 ctab core stat lbuf_trx lbuf_rx2
FORMAL_RUNS += statcap_trxs0 statcap_trxs1 statcap_rx2s0 statcap_rx2s1 statcap_fhs0 statcap_fhs1
FORMAL_RUNS += csr_trx csr_rx2 csr_fh
FORMAL_RUNS += ing_trx ing_fh ing_rx2s0 ing_rx2s1 gov enc encdrain
FORMAL_TIMEOUT ?= 600

# Bounded runs in which every cover statement of the wrappers must be reached
FORMAL_COVERS := cover_rob cover_disp cover_ctab cover_core cover_stat cover_lbuf
FORMAL_COVERS += statcap_cover statcap_coverfh csr_cover csr_coverfh
FORMAL_COVERS += cover_gov cover_ingtrx cover_ingfh cover_ingrx2 cover_enc

formal_file = $(word 1,$(subst _, ,$*))
formal_task = $(word 2,$(subst _, ,$*))

.PHONY: formal formal-cover

formal: $(addprefix formal-,$(FORMAL_RUNS))
	@echo "formal: $(words $(FORMAL_RUNS)) proofs passed"

formal-cover: $(addprefix formal-,$(FORMAL_COVERS))
	@echo "formal-cover: $(words $(FORMAL_COVERS)) runs reached every cover"

formal-%:
	@mkdir -p $(FORMAL_BUILD)
	cd $(FORMAL_DIR) && TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) \
	  $(SBY) -f -d $(FORMAL_BUILD)/$* $(formal_file).sby $(formal_task)
