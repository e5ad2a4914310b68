# Slang lint options, each with its reason

# Add the extra warning group, which checks width truncation, and fail on any warning
-Wextra
-Werror

# The RTL gives every unique case a default arm, so that a value outside the items still has a
# defined assignment in synthesis and in simulation.
-Wno-case-redundant-default
