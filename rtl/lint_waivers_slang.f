// slang warnings fail the lint
-Werror
