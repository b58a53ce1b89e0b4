// =============================================================================
// slang.f : slang lint options
// =============================================================================

--std=1800-2017
--error-limit=0
-Wextra
-Werror

// Width casts in parameterized code are exact in some builds and needed in
// others, so a cast to the same type is not an error.
-Wno-useless-cast

// A unique case keeps a default branch to drive known values in synthesis.
-Wno-case-redundant-default
