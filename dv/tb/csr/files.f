../../../rtl/ekt_csr.v
tb_csr.sv
