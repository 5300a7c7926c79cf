# bk_rxp layout

# Leave room for the 6 um halos of its 35 register files, which take about
# two thirds of a die at 40 percent
export CORE_UTILIZATION = 30
