[tasks]
port2_depth8
port4_depth16
push3_pop2_depth8
push5_pop4_depth16

[options]
port2_depth8: mode prove
port4_depth16: mode bmc
port4_depth16: depth 9
push3_pop2_depth8: mode bmc
push3_pop2_depth8: depth 10
push5_pop4_depth16: mode bmc
push5_pop4_depth16: depth 7

[engines]
port2_depth8: abc pdr
port4_depth16: abc bmc3
push3_pop2_depth8: abc bmc3
push5_pop4_depth16: abc bmc3

[script]
port2_depth8: read_slang -D FORMAL -D SYNTHESIS --top gec_out_rec_formal -G DEPTH=8 -G WIDTH=1 -G PUSH_NUM=2 -G POP_NUM=2 -G BANK_NUM=2 gec_ram_1r1w.sv gec_out_ptr.sv gec_out_rec.sv gec_out_rec_props.sv gec_out_rec_formal.sv
port4_depth16: read_slang -D FORMAL -D SYNTHESIS --top gec_out_rec_formal -G DEPTH=16 -G WIDTH=1 -G PUSH_NUM=4 -G POP_NUM=4 -G BANK_NUM=4 gec_ram_1r1w.sv gec_out_ptr.sv gec_out_rec.sv gec_out_rec_props.sv gec_out_rec_formal.sv
push3_pop2_depth8: read_slang -D FORMAL -D SYNTHESIS --top gec_out_rec_formal -G DEPTH=8 -G WIDTH=1 -G PUSH_NUM=3 -G POP_NUM=2 -G BANK_NUM=4 gec_ram_1r1w.sv gec_out_ptr.sv gec_out_rec.sv gec_out_rec_props.sv gec_out_rec_formal.sv
push5_pop4_depth16: read_slang -D FORMAL -D SYNTHESIS --top gec_out_rec_formal -G DEPTH=16 -G WIDTH=1 -G PUSH_NUM=5 -G POP_NUM=4 -G BANK_NUM=8 gec_ram_1r1w.sv gec_out_ptr.sv gec_out_rec.sv gec_out_rec_props.sv gec_out_rec_formal.sv
prep -top gec_out_rec_formal

[files]
../../rtl/gec_ram_1r1w.sv
../../rtl/gec_out_ptr.sv
../../rtl/gec_out_rec.sv
gec_out_rec_props.sv
gec_out_rec_formal.sv
