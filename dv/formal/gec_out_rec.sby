[tasks]
port2_depth8
port4_depth16

[options]
port2_depth8: mode prove
port4_depth16: mode bmc
port4_depth16: depth 9

[engines]
port2_depth8: abc pdr
port4_depth16: abc bmc3

[script]
port2_depth8: read_slang -D FORMAL -D SYNTHESIS --top gec_out_rec_formal -G DEPTH=8 -G WIDTH=1 -G PORT_NUM=2 gec_ram_1r1w.sv gec_out_rec.sv gec_out_rec_props.sv gec_out_rec_formal.sv
port4_depth16: read_slang -D FORMAL -D SYNTHESIS --top gec_out_rec_formal -G DEPTH=16 -G WIDTH=1 -G PORT_NUM=4 gec_ram_1r1w.sv gec_out_rec.sv gec_out_rec_props.sv gec_out_rec_formal.sv
prep -top gec_out_rec_formal

[files]
../../rtl/gec_ram_1r1w.sv
../../rtl/gec_out_rec.sv
gec_out_rec_props.sv
gec_out_rec_formal.sv
