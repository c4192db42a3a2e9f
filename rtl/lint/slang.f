// extra warnings, all treated as errors
-Wextra
