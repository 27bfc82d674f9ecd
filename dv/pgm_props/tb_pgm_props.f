-f formal/fk_pgm_formal.f
dv/pgm_props/tb_pgm_props.sv
