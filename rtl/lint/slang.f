# Lint waivers for slang
#
# Each waiver is one -Wno-NAME line with its reason on the line above.
