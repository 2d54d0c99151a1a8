# Mutant m020
#
# The fault turns the select of min_i0 from < into <=. The two differ only
# when min_u2 equals min_u0, and then both arms carry the same value. The
# runner places these lines ahead of srg_llr.eqy, which proves the whole
# unit.
