[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS --top gec_csr_formal gec_pkg.sv gec_csr.sv gec_csr_props.sv gec_csr_formal.sv
prep -top gec_csr_formal

[files]
../../rtl/gec_pkg.sv
../../rtl/gec_csr.sv
gec_csr_props.sv
gec_csr_formal.sv
