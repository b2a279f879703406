[gold]
read_slang --keep-hierarchy --top gec_pss_out rtl/gec_pss_pkg.sv rtl/gec_ram_1r1w.sv rtl/gec_out_ptr.sv rtl/gec_out_rec.sv rtl/gec_pss_out.sv
hierarchy -top gec_pss_out
blackbox gec_out_rec*
prep -top gec_pss_out

[gate]
read_slang --keep-hierarchy --top gec_pss_out rtl/gec_pss_pkg.sv rtl/gec_ram_1r1w.sv rtl/gec_out_ptr.sv rtl/gec_out_rec.sv build/mut/m51/rtl/gec_pss_out.sv
hierarchy -top gec_pss_out
blackbox gec_out_rec*
prep -top gec_pss_out

[strategy sat]
use sat
depth 5
