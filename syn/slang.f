-Wextra
-Werror
