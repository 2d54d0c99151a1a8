# Mutant m038
#
# The fault changes the digits of soft level 1. The digits are taken from
# level_reg, which is loaded in every cycle from level_next, an entry of
# INDEX_LEVELS, and no entry of SRG_LAMBDA_D gives level 1. level_reg is
# therefore left out of the match points, so that the proof follows it back
# to s_context, and the digits are matched, so that the sums of the products
# stay in partitions of their own. The original's level_reg starts unknown,
# so the proof holds from the first clock edge on. The runner places these
# lines ahead of srg_cancel.eqy, which proves the whole unit on srg_defs.vh
# of the tree under test.

[match *]
gold-nomatch level_reg
gold-match *digits

[collect *]
group *digits
