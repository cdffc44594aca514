# The 80 register-file macros of the record store bring their pins out on M4
# at every track. At the common settings the first routing pass left 22,552
# violations, most of them M4 spacing to the macros' pins, so the macros get
# a wider halo and the core more room.
export CORE_UTILIZATION = 30
export MACRO_PLACE_HALO = 6 6
