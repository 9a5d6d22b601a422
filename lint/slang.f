// ============================================================================
// slang.f : slang options for the shipped builds
// ============================================================================
--std 1364-2005
-Wextra
-Werror
