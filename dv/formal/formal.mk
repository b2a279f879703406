# formal proofs at small sizes, and their concurrent twins bound into the unit testbenches

FORMAL_DIR     := dv/formal
FORMAL_OUT     := build/formal
FORMAL_PROOFS  := gec_out_fifo gec_out_rec gec_csr gec_ing gec_act_cnt
FORMAL_TIMEOUT := 420
FORMAL_TWINS   := out csr act ing

FORMAL_VFLAGS := --binary --timing --assert --x-initial unique --x-assign unique --timescale 1ns/1ps \
                 -Wno-fatal -Wno-lint -Wno-style -j 4
FORMAL_VRUN   := +verilator+rand+reset+2 +verilator+seed+1 +seed=1

# unit testbench sources with the bind files of each twin
FORMAL_TWIN_TOP_out := gec_out_tb
FORMAL_TWIN_SRC_out := rtl/gec.vlt rtl/gec_pkg.sv rtl/gec_ram_1r1w.sv rtl/gec_out_ptr.sv rtl/gec_out_fifo.sv \
                       rtl/gec_out_rec.sv rtl/gec_out.sv \
                       $(FORMAL_DIR)/gec_out_fifo_props.sv $(FORMAL_DIR)/gec_out_fifo_bind.sv \
                       $(FORMAL_DIR)/gec_out_rec_props.sv $(FORMAL_DIR)/gec_out_rec_bind.sv \
                       dv/unit/out/gec_out_tb.sv
FORMAL_TWIN_TOP_csr := tb_csr
FORMAL_TWIN_SRC_csr := rtl/gec_pkg.sv rtl/gec_csr.sv \
                       $(FORMAL_DIR)/gec_csr_props.sv $(FORMAL_DIR)/gec_csr_bind.sv \
                       dv/unit/crc/tb_csr.sv
FORMAL_TWIN_TOP_act := gec_act_tb
FORMAL_TWIN_SRC_act := rtl/gec_pkg.sv rtl/gec_ram_sp.sv rtl/gec_ram_1r1w.sv rtl/gec_act_table.sv \
                       rtl/gec_act_cnt.sv rtl/gec_act.sv \
                       $(FORMAL_DIR)/gec_act_cnt_props.sv $(FORMAL_DIR)/gec_act_cnt_bind.sv \
                       dv/unit/act/gec_act_tb.sv
FORMAL_TWIN_TOP_ing := gec_ing_tb
FORMAL_TWIN_SRC_ing := rtl/gec_pkg.sv rtl/gec_ing_hq.sv rtl/gec_ing_rec.sv rtl/gec_ing.sv \
                       $(FORMAL_DIR)/gec_ing_hq_props.sv $(FORMAL_DIR)/gec_ing_hq_bind.sv \
                       dv/unit/ing/gec_ing_tb.sv

.PHONY: formal formal-proofs formal-twins

formal: formal-proofs formal-twins
	@echo "formal passed"

formal-proofs: $(FORMAL_PROOFS:%=formal-prove-%)

formal-twins: $(FORMAL_TWINS:%=formal-twin-%)

# sby exits non-zero on a failed, undecided or timed-out proof
formal-prove-%: $(FORMAL_DIR)/%.sby
	mkdir -p $(FORMAL_OUT)
	cd $(FORMAL_DIR) && TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) \
	  sby -f --prefix $(abspath $(FORMAL_OUT))/$* $*.sby >$(abspath $(FORMAL_OUT))/$*.log 2>&1 \
	  || { grep -E 'summary|DONE|failed' $(abspath $(FORMAL_OUT))/$*.log | tail -n 20; \
	       echo "$*: proof failed"; exit 1; }
	@grep -E 'DONE|Elapsed clock' $(FORMAL_OUT)/$*.log | sed 's/^SBY *[0-9:]* */$*: /'

formal-twin-%:
	mkdir -p $(FORMAL_OUT)/twin
	verilator $(FORMAL_VFLAGS) --top-module $(FORMAL_TWIN_TOP_$*) -Mdir $(FORMAL_OUT)/twin/$* -o sim \
	  $(FORMAL_TWIN_SRC_$*) >$(FORMAL_OUT)/twin/$*_build.log 2>&1 \
	  || { tail -n 30 $(FORMAL_OUT)/twin/$*_build.log; echo "$*: twin build failed"; exit 1; }
	timeout 600 $(FORMAL_OUT)/twin/$*/sim $(FORMAL_VRUN) >$(FORMAL_OUT)/twin/$*.log 2>&1 \
	  || { tail -n 30 $(FORMAL_OUT)/twin/$*.log; echo "$*: twin run failed"; exit 1; }
	@if grep -q -i 'assertion failed' $(FORMAL_OUT)/twin/$*.log || ! grep -q '^PASS' $(FORMAL_OUT)/twin/$*.log; \
	  then tail -n 30 $(FORMAL_OUT)/twin/$*.log; echo "$*: twin run failed"; exit 1; fi
	@echo "$*: twins passed in $(FORMAL_TWIN_TOP_$*)"
