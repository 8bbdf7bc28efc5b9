dv/model/tests/tb_model.sv
