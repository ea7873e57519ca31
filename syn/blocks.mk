# Layout blocks of the large build, largest first
#
# PNR_PARAMS_<module>  parameters at the large build (Tcl list of name value)
# PNR_UTIL_<module>    core utilization in percent, default 40
# PNR_DENSITY_<module> global placement density, default the platform's
# PNR_DIE_<module>, PNR_CORE_<module>  die and core area (x1 y1 x2 y2, µm)
#                      in place of the utilization
# PNR_MACROS_<module>  laid-out blocks placed as macros inside this one

PNR_BLOCKS = psb_fence

# admission fence and tag tracker
PNR_UTIL_psb_fence = 40
