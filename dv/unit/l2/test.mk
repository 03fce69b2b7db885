UNIT_TESTS += l2_model
l2_model_TOP := tb_l2_model
l2_model_FILES := dv/tb/bsk_mem_pkg.sv dv/tb/l2/bsk_l2_model.sv dv/assert/bsk_cluster_sva.sv dv/unit/l2/tb_l2_model.sv
l2_model_DEFINES := +define+BSK_CLUSTER_SVA_NO_BIND
l2_model_PLUSARGS :=

UNIT_TESTS += l2_model_errors
l2_model_errors_TOP := tb_l2_model
l2_model_errors_FILES := dv/tb/bsk_mem_pkg.sv dv/tb/l2/bsk_l2_model.sv dv/assert/bsk_cluster_sva.sv dv/unit/l2/tb_l2_model.sv
l2_model_errors_DEFINES := +define+BSK_CLUSTER_SVA_NO_BIND +define+TB_NEGATIVE
l2_model_errors_PLUSARGS :=

UNIT_TESTS += walker_model
walker_model_TOP := tb_walker_model
walker_model_FILES := dv/tb/bsk_mem_pkg.sv dv/tb/walker/bsk_walker_model.sv dv/assert/bsk_cluster_sva.sv dv/unit/l2/tb_walker_model.sv
walker_model_DEFINES := +define+BSK_CLUSTER_SVA_NO_BIND
walker_model_PLUSARGS :=
