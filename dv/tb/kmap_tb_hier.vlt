`verilator_config
hier_block -module "kmap_stage"
hier_block -module "kmap_prs"
hier_block -module "kmap_dep"
