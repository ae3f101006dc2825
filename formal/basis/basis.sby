[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL -I . nbl_pkg.sv nbl_basis.sv nbl_basis_formal.sv --top nbl_basis_formal
prep -top nbl_basis_formal

[files]
../../rtl/nbl_pkg.sv
../../rtl/nbl_types.svh
../../rtl/nbl_basis.sv
nbl_basis_formal.sv
