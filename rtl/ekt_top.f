-F ekt_engine.f
ekt_fifo.v
ekt_gearbox.v
ekt_wide_gearbox.v
ekt_band_buffer.v
ekt_egress_soft_buffer.v
ekt_egress_soft.v
ekt_egress_chunk.v
ekt_egress_wide.v
ekt_egress_wide_soft.v
ekt_ingress.v
ekt_egress.v
ekt_csr.v
ekt_enc_columns.v
ekt_enc_output.v
ekt_enc_output_wide.v
ekt_enc_widen.v
ekt_enc_planes.v
ekt_enc_packer.v
ekt_enc_cube.v
ekt_encoder.v
ekt_top.v
