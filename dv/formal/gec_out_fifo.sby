[tasks]
port2_depth4
port4_depth8

[options]
mode prove

[engines]
abc pdr

[script]
port2_depth4: read_slang -D FORMAL -D SYNTHESIS --top gec_out_fifo_formal -G DEPTH=4 -G WIDTH=2 -G PORT_NUM=2 gec_out_ptr.sv gec_out_fifo.sv gec_out_fifo_props.sv gec_out_fifo_formal.sv
port4_depth8: read_slang -D FORMAL -D SYNTHESIS --top gec_out_fifo_formal -G DEPTH=8 -G WIDTH=2 -G PORT_NUM=4 gec_out_ptr.sv gec_out_fifo.sv gec_out_fifo_props.sv gec_out_fifo_formal.sv
prep -top gec_out_fifo_formal

[files]
../../rtl/gec_out_ptr.sv
../../rtl/gec_out_fifo.sv
gec_out_fifo_props.sv
gec_out_fifo_formal.sv
