# settings of the router's own repair, sourced before each step that places,
# sizes or buffers cells: speed is priced well above area, since the cores
# keep room, and where the worst path cannot meet the clock the repair goes on
# with the ends that can
set_opt_config -area_per_period 20 -close_reachable 1
