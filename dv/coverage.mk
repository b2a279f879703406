# line, branch and cover point coverage of the rtl, from the unit and top-level tests

COV_DIR        ?= build/cov
COV_JOBS       ?= $(shell nproc)
COV_BUILD_JOBS ?= 2
COV_TIMEOUT    ?= 900
COV_MIN        ?= 90

COV_EXCL  := dv/cover/exclusions.vlt
COV_FLAGS := --coverage-line --coverage-user $(COV_EXCL)
COV_BIND  := dv/cover/gec_cover_ing.sv dv/cover/gec_cover_prs.sv dv/cover/gec_cover_act.sv \
             dv/cover/gec_cover_out.sv dv/cover/gec_cover_bind.sv
COV_RUN   := +verilator+rand+reset+2 +verilator+error+limit+1000000

# The long target and stall runs stay in make test only, to keep the CI time
# down.
COV_TB_SKIP  := target_64b:% target_mix:% target_counters:full:% stall_%
COV_TB_TESTS := $(filter-out $(COV_TB_SKIP),$(TB_TESTS))
COV_TB_STD   := std_stacks

# unit testbenches: name, top, sources, parameters and defines, seeds, arguments. Tests,
# parameters and seeds come from the params.mk of each unit, which its own make target reads.
include dv/unit/ing/params.mk dv/unit/prs/params.mk dv/unit/act/params.mk dv/unit/out/params.mk \
        dv/unit/crc/params.mk

COV_UNIT_ING := dv/unit/ing/gec_ing_tb.sv
COV_UNIT_PRS := dv/unit/prs/gec_prs_tb.sv
COV_UNIT_ACT := dv/unit/act/gec_act_tb.sv
COV_UNIT_OUT := dv/unit/out/gec_out_tb.sv
COV_MACROS   := dv/macros/fakeram_256x64.sv dv/macros/fakeregfile_128x64.sv

COV_UNITS := $(ING_TESTS:%=ing%) $(PRS_STAGES:%=prs%) act act_macro out $(CRC_RUNS)

# $(1) name, $(2) top, $(3) sources, $(4) parameters and defines, $(5) seeds, $(6) arguments
define cov_unit_vars
cov_top_$(1)   := $(2)
cov_src_$(1)   := $(3)
cov_par_$(1)   := $(4)
cov_seeds_$(1) := $(5)
cov_args_$(1)  := $(6)
endef

$(foreach test,$(ING_TESTS),\
  $(eval $(call cov_unit_vars,ing$(test),gec_ing_tb,$(COV_UNIT_ING),-GTEST=$(test),$(ING_SEEDS),)))
$(foreach stages,$(PRS_STAGES),\
  $(eval $(call cov_unit_vars,prs$(stages),gec_prs_tb,$(COV_UNIT_PRS),-GSTAGE_NUM=$(stages),$(PRS_SEEDS),)))
$(eval $(call cov_unit_vars,act,gec_act_tb,$(COV_UNIT_ACT),,$(ACT_SEEDS),+cycles=$(ACT_CYCLES)))
$(eval $(call cov_unit_vars,act_macro,gec_act_tb,$(COV_MACROS) $(COV_UNIT_ACT),+define+GEC_ASAP7_MACROS,\
  $(ACT_SEEDS),+cycles=$(ACT_CYCLES)))
$(eval $(call cov_unit_vars,out,gec_out_tb,$(COV_UNIT_OUT),,$(OUT_SEEDS),))
$(foreach run,$(CRC_RUNS),\
  $(eval $(call cov_unit_vars,$(run),$(CRC_TOP_$(run)),dv/unit/crc/$(CRC_TOP_$(run)).sv,$(CRC_PAR_$(run)),\
    $(CRC_SEEDS),)))

# the unit runs are short, so their large generated code is compiled without optimization
COV_UNIT_VFLAGS := --binary --timing --assert --timescale 1ns/1ps --x-initial unique \
                   --x-assign unique -Wno-fatal -Wno-lint -Wno-style $(COV_FLAGS) \
                   -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0"

# $(1) unit
define cov_unit
$(COV_DIR)/unit/$(1)/sim: rtl/gec.f $(wildcard rtl/*.sv) $(cov_src_$(1)) $(COV_EXCL)
	@mkdir -p $(COV_DIR)/unit/$(1)
	verilator $(COV_UNIT_VFLAGS) $(cov_par_$(1)) -j $(COV_BUILD_JOBS) \
	  --top-module $(cov_top_$(1)) -Mdir $(COV_DIR)/unit/$(1) -o sim \
	  -f rtl/gec.f $(cov_src_$(1)) >$(COV_DIR)/unit/$(1)/build.log 2>&1 \
	  || { rm -f $$@; tail -n 20 $(COV_DIR)/unit/$(1)/build.log; exit 1; }

$(foreach seed,$(cov_seeds_$(1)),$(COV_DIR)/dat/unit_$(1)_$(seed).dat): \
    $(COV_DIR)/dat/unit_$(1)_%.dat: $(COV_DIR)/unit/$(1)/sim
	@mkdir -p $(COV_DIR)/dat $(COV_DIR)/logs
	@rm -f $$@
	-timeout $(COV_TIMEOUT) $(COV_DIR)/unit/$(1)/sim $(COV_RUN) +verilator+seed+$$* +seed=$$* \
	  $(cov_args_$(1)) +verilator+coverage+file+$$@ >$(COV_DIR)/logs/unit_$(1)_$$*.log 2>&1
	@grep -q '^PASS' $(COV_DIR)/logs/unit_$(1)_$$*.log \
	  || echo "unit $(1) seed $$* did not pass, see $(COV_DIR)/logs/unit_$(1)_$$*.log"
endef

COV_UNIT_DATS := $(foreach unit,$(COV_UNITS),\
                   $(foreach seed,$(cov_seeds_$(unit)),$(COV_DIR)/dat/unit_$(unit)_$(seed).dat))

$(foreach unit,$(COV_UNITS),$(eval $(call cov_unit,$(unit))))

# top-level builds with the cover points bound in
COV_TB_BUILDS := $(sort $(foreach test,$(COV_TB_TESTS),$(word 2,$(subst :, ,$(test)))))

$(COV_DIR)/tb/%/Vgec_tb: $(TB_DEPS) $(COV_BIND) $(COV_EXCL)
	@mkdir -p $(COV_DIR)/tb
	verilator $(TB_VFLAGS) -j $(COV_BUILD_JOBS) $(COV_FLAGS) $(TB_PAR_$*) -Mdir $(COV_DIR)/tb/$* \
	  $(TB_SRC) $(COV_BIND) >$(COV_DIR)/tb/build_$*.log 2>&1 \
	  || { rm -f $@; tail -n 20 $(COV_DIR)/tb/build_$*.log; exit 1; }

$(COV_DIR)/std/std.prog: dv/scripts/gen_std_cases.py $(wildcard dv/tests/cases/*.py)
	@mkdir -p $(COV_DIR)/logs
	rm -rf $(COV_DIR)/std
	python3 dv/scripts/gen_std_cases.py --out $(COV_DIR)/std >$(COV_DIR)/logs/gen_std.log 2>&1 \
	  || { rm -f $@; tail -n 20 $(COV_DIR)/logs/gen_std.log; exit 1; }

cov_field = $(word $(1),$(subst :, ,$(2)))

# $(1) name, $(2) build, $(3) seed, $(4) extra arguments
define cov_tb
$(COV_DIR)/dat/tb_$(1)_$(2).dat: $(COV_DIR)/tb/$(2)/Vgec_tb \
    $(if $(filter $(1),$(COV_TB_STD)),$(COV_DIR)/std/std.prog)
	@mkdir -p $(COV_DIR)/dat $(COV_DIR)/logs
	@rm -f $$@
	-timeout $(COV_TIMEOUT) $(COV_DIR)/tb/$(2)/Vgec_tb +TEST=$(1) +SEED=$(3) +STD_DIR=$(COV_DIR)/std \
	  $(4) $(COV_RUN) +verilator+seed+$(3) +verilator+coverage+file+$$@ \
	  >$(COV_DIR)/logs/tb_$(1)_$(2).log 2>&1
	@grep -q '^TEST $(1) PASS' $(COV_DIR)/logs/tb_$(1)_$(2).log \
	  || echo "test $(1) ($(2)) did not pass, see $(COV_DIR)/logs/tb_$(1)_$(2).log"
endef

COV_TB_DATS := $(foreach test,$(COV_TB_TESTS),\
                 $(COV_DIR)/dat/tb_$(call cov_field,1,$(test))_$(call cov_field,2,$(test)).dat)

$(foreach test,$(COV_TB_TESTS),$(eval $(call cov_tb,$(call cov_field,1,$(test)),$(call cov_field,2,$(test)),$(call cov_field,3,$(test)),$(wordlist 4,9,$(subst :, ,$(test))))))

.PHONY: coverage cov-runs
cov-runs: $(COV_TB_DATS) $(COV_UNIT_DATS)

# the top-level builds and runs first, so that the unit builds fill the gaps
coverage:
	@mkdir -p $(COV_DIR)
	@rm -f $(COV_DIR)/dat/*.dat
	@-$(MAKE) --no-print-directory -k -j $(COV_JOBS) \
	  $(COV_TB_BUILDS:%=$(COV_DIR)/tb/%/Vgec_tb) cov-runs >$(COV_DIR)/runs.log 2>&1
	@grep -E 'did not pass|Error|error:' $(COV_DIR)/runs.log | grep -v '^make' | head -n 40 || true
	@dv/cover/report.sh $(COV_DIR) $(COV_MIN) $(COV_EXCL) $(COV_UNIT_DATS) $(COV_TB_DATS)
