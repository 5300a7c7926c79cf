# bk_tx layout

# Leave perimeter for its 13,914 port bits
export CORE_UTILIZATION = 20
