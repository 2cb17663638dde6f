# Equivalence proofs of surviving mutants. A mutant copy runs its target with GOLD set to the
# unmutated checkout, and the proof compares that checkout's unit with the copy's.
GOLD ?= $(ROOT)
EQY ?= eqy

# $(call equivalence,row,unit file,top module,internal nets left unmatched)
define equivalence
.PHONY: prove-mutant-$(1)
prove-mutant-$(1):
	@command -v $$(EQY) > /dev/null || { echo "prove-mutant-$(1): $$(EQY) not found"; exit 1; }
	rm -rf $$(BUILD)/prove_mutant_$(1) && mkdir -p $$(BUILD)/prove_mutant_$(1)
	printf '%s\n' '[gold]' \
	  'read_slang -DSYNTHESIS $$(GOLD)/rtl/bfs_pkg.sv $$(GOLD)/$(2) --top $(3)' 'prep -top $(3)' '' \
	  '[gate]' 'read_slang -DSYNTHESIS $$(ROOT)/rtl/bfs_pkg.sv $$(ROOT)/$(2) --top $(3)' 'prep -top $(3)' '' \
	  '[match $(3)]' $(foreach net,$(4),'gold-nomatch $(net)' 'gate-nomatch $(net)') '' \
	  '[strategy sat]' 'use sat' 'depth 5' > $$(BUILD)/prove_mutant_$(1)/proof.eqy
	cd $$(BUILD)/prove_mutant_$(1) && $$(EQY) -f proof.eqy > proof.log 2>&1 \
	  || { tail -20 proof.log; exit 1; }
	@grep -q 'Successfully proved designs equivalent' $$(BUILD)/prove_mutant_$(1)/proof.log \
	  || { echo "prove-mutant-$(1): no proof in the log"; exit 1; }
	@echo "prove-mutant-$(1): equivalent"
endef

# the seed range of 48 words ends where the signatures start and takes in only the count
# words, which are mapped themselves, and only the OR of the ranges is read
$(eval $(call equivalence,41,rtl/bfs_apb_regs.sv,bfs_apb_regs,bank_hit))
