# =============================================================================
# slang.f : slang lint options and waivers
# =============================================================================
-Wextra
-Werror
