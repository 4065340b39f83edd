// Warnings on top of the default set
-Wextra

// A default branch is kept in full case statements to resolve X selects
-Wno-case-redundant-default

// Casts that widen in one build or parameter set are redundant in another
-Wno-useless-cast

// Stop on any warning left
--error-limit=50
-Werror

// Only findings on the console
-q
