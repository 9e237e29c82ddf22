# Warnings
# Take every default and extra warning, and refuse the design on any.
-Wextra
-Werror
--error-limit 0

# Macro models
# The behavioural models of the RAM macros are simulation-only and are judged by no lint.
--suppress-warnings rtl/sim/*
