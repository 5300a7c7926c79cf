# bk_sch layout

# Leave perimeter for its 13,966 port bits, as for bk_con
export CORE_UTILIZATION = 30
