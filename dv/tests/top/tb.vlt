`verilator_config
// Keep the generator states of the models as real variables. At -O2, Verilator 5.052 localizes a variable
// that an always block updates only through an inout argument, so its value is lost between cycles and
// every random stall or gap freezes.
public -module "jv_axi_mem" -var "random_state"
public -module "jv_se_sink" -var "random_state"
public -module "jv_filter_model" -var "random_state"
public -module "jv_apb_master" -var "random_state"

// Keep the environment a module of its own. Inlined into the top, its types land in the top's class,
// which the tests refer to while the top refers to the tests, and Verilator 5.052 writes headers that
// include each other.
no_inline -module "jv_top_env"
