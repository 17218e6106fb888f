`verilator_config
// Lane, tap and error modules are kept as classes of their own to cut the C++ size.
no_inline -module "pdsp_eq_slice"
no_inline -module "pdsp_eq_tap"
no_inline -module "pdsp_eq_cma"
no_inline -module "pdsp_eq_ref_rom"
