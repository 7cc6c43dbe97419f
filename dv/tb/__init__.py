# Adamite-IPE cocotb environment
