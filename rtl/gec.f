rtl/gec_pkg.sv
rtl/gec_ram_sp.sv
rtl/gec_ram_1r1w.sv
rtl/gec_out_ptr.sv
rtl/gec_ing_hq.sv
rtl/gec_ing_rec.sv
rtl/gec_ing.sv
rtl/gec_ptb_port.sv
rtl/gec_ptb.sv
rtl/gec_prs_stage.sv
rtl/gec_prs.sv
rtl/gec_tcam_store.sv
rtl/gec_crt_bank.sv
rtl/gec_crt.sv
rtl/gec_rul_prio.sv
rtl/gec_rul_bank.sv
rtl/gec_rul.sv
rtl/gec_act_table.sv
rtl/gec_act_cnt.sv
rtl/gec_act.sv
rtl/gec_out_fifo.sv
rtl/gec_out_rec.sv
rtl/gec_out.sv
rtl/gec_csr.sv
rtl/gec_top.sv
