+define+ELS_MODEL_DUT
rtl/config/large/els_config_pkg.sv
rtl/pkg/els_pkg.sv
dv/model/els_model_top.sv
