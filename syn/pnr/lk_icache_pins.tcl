# Pin groups of lk_icache, read before the pins are placed

# The restart valid closes both ready outputs within the same cycle, so the three pins sit
# side by side and the path stays short
set_io_pin_constraint -group -order -pin_names {i_restart[116] o_fetch_ready o_probe_ready}
