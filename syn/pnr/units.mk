# Units laid out by make pnr, smallest first, and the sizes they are built at
# A unit past 40,000 cells is built smaller through the parameters of its top, and an empty
# entry means the shipped size. doc/synthesis.rst (Layout) gives the reasons.

PNR_UNITS := memport regs alloc ingress cold

PNR_PARAMETERS_memport :=
PNR_PARAMETERS_regs    :=
PNR_PARAMETERS_alloc   :=
PNR_PARAMETERS_ingress := TRACKERS=8 RESERVED=1
PNR_PARAMETERS_cold    := LANES=1
