# Flow hook: the virtual clock of the port delays takes the latency of the
# clock tree at every later step, and the setting is kept in the database.
align_virtual_clocks -follow
