# slang warning settings
-Wextra
