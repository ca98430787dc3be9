// Warnings of the slang run; every one is an error
-Wextra
-Wconversion
-Werror
--error-limit=0
