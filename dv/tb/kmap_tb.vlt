`verilator_config
// the stage keeps its own class and files
no_inline -module "kmap_stage"
