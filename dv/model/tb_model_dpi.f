dv/model/tb_model_dpi.sv
