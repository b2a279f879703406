# line, branch and cover point coverage of the scanner rtl, from its unit and top-level tests

PSS_COV_DIR        ?= build/pss_cov
PSS_COV_JOBS       ?= $(shell nproc)
PSS_COV_BUILD_JOBS ?= 2
PSS_COV_TIMEOUT    ?= 900
PSS_COV_MIN        ?= 90

PSS_COV_EXCL  := dv/cover/exclusions.vlt
PSS_COV_FLAGS := --coverage-line --coverage-user $(PSS_COV_EXCL)
PSS_COV_BIND  := dv/pss/cover/gec_pss_cover.sv dv/pss/cover/gec_pss_cover_bind.sv
PSS_COV_RUN   := +verilator+rand+reset+2 +verilator+error+limit+1000000
PSS_COV_UNIT_VFLAGS := --binary --timing --assert --timescale 1ns/1ps --x-initial unique \
                       --x-assign unique -Wno-fatal -Wno-lint -Wno-style $(PSS_COV_FLAGS) \
                       -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0"

# unit testbenches: top, sources, parameters, seeds, arguments
PSS_COV_UNITS := ing cmp tbl tbl_small acc acc_small

pss_cov_top_ing       := gec_pss_ing_tb
pss_cov_src_ing       := rtl/gec_pss_pkg.sv rtl/gec_pss_ing.sv dv/pss/unit/ing/gec_pss_ing.vlt \
                         dv/pss/unit/ing/gec_pss_ing_tb.sv
pss_cov_args_ing      := +cycles=50000
pss_cov_top_cmp       := gec_pss_cmp_tb
pss_cov_src_cmp       := rtl/gec_pss_pkg.sv rtl/gec_pss_cmp_sig.sv rtl/gec_pss_cmp.sv \
                         dv/pss/unit/cmp/gec_pss_cmp.vlt dv/pss/unit/cmp/gec_pss_cmp_tb.sv
pss_cov_par_cmp       := -GSIG_NUM=5 --unroll-count 8 --output-split 20000
pss_cov_seeds_cmp     := 1
pss_cov_top_tbl       := gec_pss_tbl_tb
pss_cov_src_tbl       := rtl/gec_pss_pkg.sv rtl/gec_pss_tbl.sv rtl/gec_pss_csr.sv \
                         dv/pss/unit/tbl/gec_pss_tbl.vlt dv/pss/unit/tbl/gec_pss_tbl_tb.sv
pss_cov_args_tbl      := +cycles=40000
pss_cov_seeds_tbl     := 1 2
pss_cov_top_tbl_small := $(pss_cov_top_tbl)
pss_cov_src_tbl_small := $(pss_cov_src_tbl)
pss_cov_par_tbl_small := -GSIG_NUM=5
pss_cov_args_tbl_small := $(pss_cov_args_tbl)
pss_cov_seeds_tbl_small := 1
pss_cov_top_acc       := gec_pss_acc_tb
pss_cov_src_acc       := rtl/gec_pss_pkg.sv rtl/gec_ram_1r1w.sv rtl/gec_out_ptr.sv rtl/gec_out_rec.sv \
                         rtl/gec_pss_acc.sv rtl/gec_pss_out.sv dv/pss/unit/acc/gec_pss_acc.vlt \
                         dv/formal/formal.vlt dv/formal/gec_out_rec_props.sv dv/formal/gec_out_rec_bind.sv \
                         dv/pss/unit/acc/gec_pss_acc_tb.sv
pss_cov_seeds_acc     := 1 2
pss_cov_top_acc_small := $(pss_cov_top_acc)
pss_cov_src_acc_small := $(pss_cov_src_acc)
pss_cov_par_acc_small := -GSIG_NUM=5
pss_cov_seeds_acc_small := 1

# $(1) unit
define pss_cov_unit
$(PSS_COV_DIR)/unit/$(1)/sim: $(filter %.sv %.vlt,$(pss_cov_src_$(1))) $(PSS_COV_EXCL)
	@mkdir -p $(PSS_COV_DIR)/unit/$(1)
	verilator $(PSS_COV_UNIT_VFLAGS) $(pss_cov_par_$(1)) -j $(PSS_COV_BUILD_JOBS) \
	  --top-module $(pss_cov_top_$(1)) -Mdir $(PSS_COV_DIR)/unit/$(1) -o sim \
	  $(pss_cov_src_$(1)) >$(PSS_COV_DIR)/unit/$(1)/build.log 2>&1 \
	  || { rm -f $$@; tail -n 20 $(PSS_COV_DIR)/unit/$(1)/build.log; exit 1; }

$(foreach seed,$(or $(pss_cov_seeds_$(1)),1),$(PSS_COV_DIR)/dat/unit_$(1)_$(seed).dat): \
    $(PSS_COV_DIR)/dat/unit_$(1)_%.dat: $(PSS_COV_DIR)/unit/$(1)/sim
	@mkdir -p $(PSS_COV_DIR)/dat $(PSS_COV_DIR)/logs
	@rm -f $$@
	timeout $(PSS_COV_TIMEOUT) $(PSS_COV_DIR)/unit/$(1)/sim $(PSS_COV_RUN) +verilator+seed+$$* \
	  +seed=$$* $(pss_cov_args_$(1)) +verilator+coverage+file+$$@ \
	  >$(PSS_COV_DIR)/logs/unit_$(1)_$$*.log 2>&1 \
	  && grep -qx 'PASS' $(PSS_COV_DIR)/logs/unit_$(1)_$$*.log \
	  && ! grep -q 'Assertion failed' $(PSS_COV_DIR)/logs/unit_$(1)_$$*.log \
	  || { echo "unit $(1) seed $$* did not pass, see $(PSS_COV_DIR)/logs/unit_$(1)_$$*.log"; \
	       rm -f $$@; exit 1; }
endef

PSS_COV_UNIT_DATS := $(foreach unit,$(PSS_COV_UNITS),\
                       $(foreach seed,$(or $(pss_cov_seeds_$(unit)),1),$(PSS_COV_DIR)/dat/unit_$(unit)_$(seed).dat))

$(foreach unit,$(PSS_COV_UNITS),$(eval $(call pss_cov_unit,$(unit))))

# top-level runs with the cover points bound in
PSS_COV_TB_TESTS := ps1_five:106 ps2_epoch:107 ps3_timeout:108 ps4_window:109 slverr:110 \
                    scan_enable:111 stats_irq:113 bus_rules:114 reset_mid:116 reset_commit:117 \
                    reset_first:118 backpressure:104 random:105:+FRAMES=1000

$(PSS_COV_DIR)/tb/Vgec_pss_tb: $(PSS_TB_DEPS) $(PSS_COV_BIND) $(PSS_COV_EXCL)
	@mkdir -p $(PSS_COV_DIR)/tb
	verilator $(PSS_TB_VFLAGS) $(PSS_COV_FLAGS) -Mdir $(PSS_COV_DIR)/tb $(PSS_TB_SRC) $(PSS_COV_BIND) \
	  >$(PSS_COV_DIR)/tb/build.log 2>&1 \
	  || { rm -f $@; tail -n 20 $(PSS_COV_DIR)/tb/build.log; exit 1; }

pss_cov_field = $(word $(1),$(subst :, ,$(2)))

# $(1) name, $(2) seed, $(3) extra arguments
define pss_cov_tb
$(PSS_COV_DIR)/dat/tb_$(1).dat: $(PSS_COV_DIR)/tb/Vgec_pss_tb
	@mkdir -p $(PSS_COV_DIR)/dat $(PSS_COV_DIR)/logs
	@rm -f $$@
	timeout $(PSS_COV_TIMEOUT) $(PSS_COV_DIR)/tb/Vgec_pss_tb +TEST=$(1) +SEED=$(2) $(3) \
	  $(PSS_COV_RUN) +verilator+seed+$(2) +verilator+coverage+file+$$@ \
	  >$(PSS_COV_DIR)/logs/tb_$(1).log 2>&1 \
	  && grep -q '^TEST $(1) PASS' $(PSS_COV_DIR)/logs/tb_$(1).log \
	  || { echo "test $(1) did not pass, see $(PSS_COV_DIR)/logs/tb_$(1).log"; rm -f $$@; exit 1; }
endef

PSS_COV_TB_DATS := $(foreach test,$(PSS_COV_TB_TESTS),$(PSS_COV_DIR)/dat/tb_$(call pss_cov_field,1,$(test)).dat)

$(foreach test,$(PSS_COV_TB_TESTS),$(eval $(call pss_cov_tb,$(call pss_cov_field,1,$(test)),$(call pss_cov_field,2,$(test)),$(call pss_cov_field,3,$(test)))))

# A run that fails leaves no data, so the report below fails on it too.
.PHONY: pss-coverage
pss-coverage:
	@mkdir -p $(PSS_COV_DIR)
	@rm -f $(PSS_COV_DIR)/dat/*.dat
	@-$(MAKE) --no-print-directory -k -j $(PSS_COV_JOBS) $(PSS_COV_DIR)/tb/Vgec_pss_tb \
	  $(PSS_COV_TB_DATS) $(PSS_COV_UNIT_DATS) >$(PSS_COV_DIR)/runs.log 2>&1
	@grep -E 'did not pass|Error|error:' $(PSS_COV_DIR)/runs.log | grep -v '^make' | head -n 40 || true
	@COV_UNITS_FILE=dv/pss/cover/units.txt COV_FILELIST=rtl/gec_pss.f COV_POINTS_DIR=dv/pss/cover/ \
	  dv/cover/report.sh $(PSS_COV_DIR) $(PSS_COV_MIN) $(PSS_COV_EXCL) $(PSS_COV_UNIT_DATS) $(PSS_COV_TB_DATS)
