# =============================================================================
# elab.ys : elaboration check of the whole design
# =============================================================================

hierarchy -check -top cpd_top

proc
flatten
hierarchy -top cpd_top

check -nolatches
stat
