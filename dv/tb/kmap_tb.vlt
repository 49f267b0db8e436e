`verilator_config
// one model of the stage serves every instance, which keeps the build short
no_inline -module "kmap_stage"
