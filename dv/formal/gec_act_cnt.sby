[options]
mode bmc
depth 11

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS --top gec_act_cnt_formal gec_pkg.sv gec_ram_1r1w.sv gec_act_cnt.sv gec_act_cnt_props.sv gec_act_cnt_formal.sv
prep -top gec_act_cnt_formal

[files]
../../rtl/gec_pkg.sv
../../rtl/gec_ram_1r1w.sv
../../rtl/gec_act_cnt.sv
gec_act_cnt_props.sv
gec_act_cnt_formal.sv
