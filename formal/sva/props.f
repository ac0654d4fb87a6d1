formal/sva/imc_ingress_props.sv
formal/sva/imc_alloc_props.sv
formal/sva/imc_memport_props.sv
