-f rtl/imc_memport.f
dv/unit/memport/tb_memport.sv
formal/sva/imc_memport_props.sv
