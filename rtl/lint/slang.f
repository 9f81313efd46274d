// =============================================================================
// slang.f : slang options for lint and elaboration
// =============================================================================

-Werror
--error-limit=0
