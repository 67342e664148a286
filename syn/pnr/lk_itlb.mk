# The same-cycle lookup (CAM, page size select and PMP check) misses its 40%
# share on RVT cells alone, so the repair may swap cells on it to LVT
export ASAP7_USE_VT = RVT LVT
