# Estragon-MIMO layout settings per entry of the layout list

# Utilization of the die for the entries that do not route at the default.
# The SINR array at four engines leaves end-of-line and cut spacing faults at
# the pin edges of the engines' x register files at 40%, and routes at 30%.
PNR_ENTRY_UTILIZATION = esm_sinr:ENGINES=4,ENGINE_W=2=0.3
