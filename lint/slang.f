// Slang options for lint
// Every warning of the extra group fails lint. A waiver is a -Wno-<name>
// line below with its reason in a comment above it.
-Wextra
-Werror
