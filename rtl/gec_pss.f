rtl/gec_pss_pkg.sv
rtl/gec_ram_1r1w.sv
rtl/gec_out_ptr.sv
rtl/gec_out_rec.sv
rtl/gec_pss_ing.sv
rtl/gec_pss_tbl.sv
rtl/gec_pss_cmp_sig.sv
rtl/gec_pss_cmp.sv
rtl/gec_pss_acc.sv
rtl/gec_pss_out.sv
rtl/gec_pss_csr.sv
rtl/gec_pss_top.sv
