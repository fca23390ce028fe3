`verilator_config
// Keep the generator states of the models as real variables. At -O2, Verilator 5.052 localizes a variable
// that an always block updates only through an inout argument, so its value is lost between cycles and
// every random stall or gap freezes.
public -module "jv_axi_mem" -var "random_state"
public -module "jv_se_sink" -var "random_state"
public -module "jv_filter_model" -var "random_state"
public -module "jv_apb_master" -var "random_state"
