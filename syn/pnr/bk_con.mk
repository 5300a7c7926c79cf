# bk_con layout

# Leave perimeter for its 23,501 port bits
export CORE_UTILIZATION = 30
