# The flow's PNR_KEEP_MODULES is not read, so the units keep their module ports by this hook, which
# runs before the first step and is stored in the database that every later step reads.
set_opt_config -keep_module_ports 1
