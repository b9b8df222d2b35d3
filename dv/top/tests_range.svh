// Range sweeps and corner cases at the top level
