# =============================================================================
# fpc_formal.mk : controller proofs in the formal table
# =============================================================================

# Each proof has a cover run of its own harness, which shows that the
# environment's assumptions still let the checked cases happen.
FPC_FORMAL := fpc-drive:dv/formal/cpd_fpc_drive.sby \
              fpc-drive-cover:dv/formal/cpd_fpc_drive_cover.sby \
              fpc-tlm:dv/formal/cpd_fpc_tlm.sby \
              fpc-tlm-cover:dv/formal/cpd_fpc_tlm_cover.sby \
              fpc-mode:dv/formal/cpd_fpc_mode.sby \
              fpc-mode-cover:dv/formal/cpd_fpc_mode_cover.sby \
              fpc-axil:dv/formal/cpd_fpc_axil.sby \
              fpc-axil-cover:dv/formal/cpd_fpc_axil_cover.sby

FORMAL_PROOFS += $(FPC_FORMAL)

# -----------------------------------------------------------------------------
# Equivalence of a surviving controller mutant
# -----------------------------------------------------------------------------
# fpc-equiv-<id> copies the RTL into the build folder, applies row <id> of
# the mutant table to the copy as run.py does, and has eqy compare the
# module of the row's file in the product (gold) with the copy (gate). Both
# are read with SYNTHESIS defined, so that the assertions stay out of the
# comparison and the sequence assertions do not stop the front end.
FPC_EQUIV_BUILD = $(abspath $(FORMAL_BUILD))/equiv
FPC_EQUIV_ROW   = import sys; sys.path.insert(0, 'dv/mutants'); \
                  from draw import read_table; from run import apply; \
                  row = [r for r in read_table('dv/mutants/mutants.tsv') if r['id'] == '$*'][0]

fpc-equiv-%:
	@rm -rf $(FPC_EQUIV_BUILD)/$* && mkdir -p $(FPC_EQUIV_BUILD)/$*/gate
	@cp -r rtl $(FPC_EQUIV_BUILD)/$*/gate/
	@$(PYTHON) -c "$(FPC_EQUIV_ROW); line, status = apply('$(FPC_EQUIV_BUILD)/$*/gate', row); \
	  sys.exit(status or 0); " || { echo "fpc-equiv-$*: row not applied"; exit 1; }
	@module=$$($(PYTHON) -c "$(FPC_EQUIV_ROW); print(row['file'].split('/')[-1][:-3])"); \
	sources=$$(grep -v '^//' rtl/fpc/fpc.f | grep '\.sv$$'); \
	{ printf '[gold]\nread_slang -D SYNTHESIS --top %s' $$module; printf ' $(CURDIR)/%s' $$sources; \
	  printf '\nprep -top %s\n\n[gate]\nread_slang -D SYNTHESIS --top %s' $$module $$module; \
	  printf ' $(FPC_EQUIV_BUILD)/$*/gate/%s' $$sources; \
	  printf '\nprep -top %s\n\n[strategy sat]\nuse sat\ndepth 10\n' $$module; \
	} > $(FPC_EQUIV_BUILD)/$*/mutant.eqy
	@cd $(FPC_EQUIV_BUILD)/$* && TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) \
	  eqy -f -d work mutant.eqy > eqy.log 2>&1; \
	  tail -1 eqy.log; grep -q "DONE (PASS" eqy.log
