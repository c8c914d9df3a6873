`verilator_config
// The ECC tests flip bits in the tag cache's data macros
public_flat_rw -module "fakeregfile_64x64" -var "mem_q"
