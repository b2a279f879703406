[tasks]
order
lane
bound

[options]
order: mode prove
lane: mode bmc
lane: depth 16
bound: mode bmc
bound: depth 40

[engines]
order: abc pdr
lane: smtbmc bitwuzla
bound: smtbmc bitwuzla

[script]
order: read_slang -D FORMAL -D FORMAL_SKIP_BOUND -D FORMAL_SKIP_TAG -D SYNTHESIS --top gec_ing_formal gec_pkg.sv gec_ing_hq.sv gec_ing_rec_open.sv gec_ing.sv gec_ing_hq_props.sv gec_ing_hq_bind.sv gec_ing_formal.sv
lane: read_slang -D FORMAL -D FORMAL_SKIP_BOUND -D SYNTHESIS --top gec_ing_formal gec_pkg.sv gec_ing_hq.sv gec_ing_rec_open.sv gec_ing.sv gec_ing_hq_props.sv gec_ing_hq_bind.sv gec_ing_formal.sv
bound: read_slang -D FORMAL -D FORMAL_SKIP_ORDER -D SYNTHESIS --top gec_ing_formal gec_pkg.sv gec_ing_hq.sv gec_ing_rec_open.sv gec_ing.sv gec_ing_hq_props.sv gec_ing_hq_bind.sv gec_ing_formal.sv
prep -top gec_ing_formal

[files]
../../rtl/gec_pkg.sv
../../rtl/gec_ing_hq.sv
../../rtl/gec_ing.sv
gec_ing_rec_open.sv
gec_ing_hq_props.sv
gec_ing_hq_bind.sv
gec_ing_formal.sv
