// Empty checker list for runs without the bound checkers
