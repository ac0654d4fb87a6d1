-f rtl/imc_memport.f
dv/tb/tb_bounds.sv
dv/unit/memport/tb_memport.sv
formal/sva/imc_memport_props.sv
