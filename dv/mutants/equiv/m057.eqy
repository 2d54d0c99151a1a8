# Mutant m057
#
# The fault changes the soft level of magnitude 3, which no entry of
# SRG_LAMBDA_D holds. soft_level and index_levels run only at elaboration,
# where they fill the constant INDEX_LEVELS, so the faulted unit elaborates
# to the same table. The runner places these lines ahead of srg_cancel.eqy,
# which proves the whole unit on srg_defs.vh of the tree under test, so a
# new table is proved again.
