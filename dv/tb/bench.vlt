`verilator_config

// Keep the large units and the tile model as modules of their own, so the 16-core bench
// compiles one copy of each instead of one per instance.
no_inline -module "cpn_decomp"
no_inline -module "cpn_compactor"
no_inline -module "cpn_seq"
no_inline -module "cpn_misr"
no_inline -module "cpn_diag"
no_inline -module "cpn_lbist_ctl"
no_inline -module "cpn_phase_shifter"
no_inline -module "cpn_owner"
no_inline -module "cpn_tile_ctl"
no_inline -module "cpn_node_extract"
no_inline -module "cpn_node_insert"
no_inline -module "tb_tile"
no_inline -module "tile_capture"
